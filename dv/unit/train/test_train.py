import random

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, Timer

from model import psram_phy as pm
from train_env import (DESKEW_RANGE, NO_CK, NO_WINDOW, NOT_READY, OP_WAKE, STEP1_NEXT_DESKEW,
                       STEP1_PREV_DESKEW, TIMEOUT, TR_OK, TRUNC_HIGH, TRUNC_LOW, TrainEnv,
                       common_window, expected_deskew,
                       expected_outcome, narrowest_window, pack, sample_beat, set_fields,
                       set_record, signed, step1_quiet, unpack)
from verify_model import PROBE_BYTES, Estimate, code_of, expected_verify, watch_words
from window_model import ZONE as ZONE_CODES, expected_window, zones

BUDGET_CYCLES = 40000
BUDGET_LONG_READS = 261  # 16-byte reads of steps 1 to 4
BUDGET_STEP_READS = (94, 125, 42)  # steps 1 and 2, step 3, step 4
WINDOW_READS = 32  # 8-byte reads of step 5
VERIFY_READS = 9
PROBE_PERIODS = 4  # 8-byte verify reads and probes
LONG_PERIODS = 8
# The model's random zone reaches 2 taps past each window edge. A read landing there can pass,
# which widens a measured window by up to 2 taps on one side and moves its centre by one, on top
# of half a tap of code rounding.
CENTRE_TOL = 1.5
# Step 5 places a sharp edge at the midpoint of two codes, so the centre is within half a tap. A
# flat random zone hides the fraction of an edge, which allows a whole tap.
WINDOW_TOL_SHARP = 0.5
WINDOW_TOL_FLAT = 1.0
# Eye positions are sums of real tap values, so a sample exactly on the bound can land a few ulps past it
ROUNDING = 1e-9
TAPS_CK_TOL = 4
# Step 3 measures windows up to the random zone wider than the model's own on each side
NARROWEST_SLACK = 4


def check_centred(env, cs, tol=CENTRE_TOL):
    """Every DQ sample of the CS's live codes lies within ``tol`` taps of its eye centre."""
    live = env.live(cs)
    eye = env.phy.devices[cs].eye
    ck_div = env.cfg[cs].ck_div
    worst = 0.0
    for bit in range(8):
        position = eye.position(bit, live["strobe"], live["deskew"][bit], ck_div, env.phy.cycle)
        worst = max(worst, abs(position))
        assert abs(position) <= tol + ROUNDING, \
            f"DQ{bit}: sample {position:+.2f} taps from its eye centre with strobe " \
            f"{live['strobe']} deskew {live['deskew'][bit]}"
    return worst


def check_taps_ck(env, end):
    expect = 2 * env.phy.devices[0].eye.beat_taps(0)
    assert abs(end.taps_ck - expect) <= TAPS_CK_TOL, \
        f"taps per CK {end.taps_ck}, the model has {expect:.1f}"


def check_stored(env, cs, index, align=0, window=None):
    """The last write of set ``index`` holds the live codes with VALID set, and with ``window``
    the references, fraction and width step 5 measured."""
    writes = [w for w in env.set_writes if w[1] == index]
    assert writes, f"set {index} never written"
    record = set_fields(writes[-1][2])
    live = env.live(cs)
    assert record["valid"] == 1
    for key in ("strobe", "deskew") if window else ("strobe", "deskew", "early", "late"):
        assert record[key] == live[key], f"set {index} {key} {record[key]}, live {live[key]}"
    assert record["drift"] == 0 and record["align"] == align, \
        f"set {index} DRIFT {record['drift']} ALIGN {record['align']:#x}"
    if window is not None:
        expect = dict(strobe=window.strobe, early=window.early_code, late=window.late_code,
                      kref_e=window.kref_e, kref_l=window.kref_l, frac=window.frac,
                      width=window.width, ref_ok=1)
        seen = {key: record[key] for key in expect}
        assert seen == expect, f"set {index} holds {seen}, step 5 gives {expect}"
    return record


SENSOR_CODE = 0x2A7


def step4_strobe(end):
    """S of step 4, the centre of the common window of step 3 that TR_EYE reports."""
    return end.early + (end.late - end.early) // 2


def window_step(env, cs, end, reads, deskew):
    """Step 5 by the model over the 8-byte reads of a training, with its zones placed from the
    step-4 strobe and the narrowest window the first zone read implies."""
    eye = env.phy.devices[cs].eye
    ck_div = env.cfg[cs].ck_div
    window_reads = [b for b in reads if b["data_periods"] == PROBE_PERIODS]
    assert window_reads, "no 8-byte read at the end of the training"
    strobe = step4_strobe(end)
    half = strobe - 4 - window_reads[0]["codes"][0]
    env.dut._log.info(f"TR_EYE {end.early}..{end.late} centre {end.centre}, zones from "
                      f"{window_reads[0]['codes'][0]} and {window_reads[len(window_reads) // 2]['codes'][0]}")
    model = narrowest_window(eye, ck_div)
    assert model // 2 <= half <= (model + NARROWEST_SLACK) // 2, \
        f"early zone from {window_reads[0]['codes'][0]} around strobe {strobe}: half window " \
        f"{half}, the model's narrowest DQ window is {model}"
    window = expected_window(env.word_log, window_reads, strobe, deskew, 2 * half)
    seen = [tuple(b["codes"]) for b in window_reads]
    assert window.complete and seen == window.codes, \
        f"window read codes {seen}, expected {window.codes}"
    return window


def check_window(env, cs, window, quiet):
    """The measured common window against the model's, at the final deskew codes."""
    live = env.live(cs)
    eye = env.phy.devices[cs].eye
    centre = eye.centre_strobe(live["deskew"], env.cfg[cs].ck_div, env.phy.cycle)
    error = window.centre / 256 - centre
    tol = WINDOW_TOL_SHARP if quiet else WINDOW_TOL_FLAT
    env.dut._log.info(f"window {window.early / 256:.3f}..{window.late / 256:.3f}, centre "
                      f"{window.centre / 256:.3f} against the model's {centre:.3f}, references "
                      f"{window.kref_e / 256:+.3f} and {window.kref_l / 256:+.3f}")
    assert abs(error) <= tol + ROUNDING, \
        f"step 5 centre {window.centre / 256:.3f}, the model's common window centre {centre:.3f}"
    assert (live["strobe"], live["early"], live["late"]) == \
        (window.strobe, window.early_code, window.late_code), \
        f"live codes {live}, step 5 gives strobe {window.strobe} and edges {window.early_code}.." \
        f"{window.late_code}"


def check_load(env, before, window):
    """The training's load carries what step 5 measured, references marked as measured."""
    loads = [load for load in env.loads[before:] if not load["shift"]]
    assert loads, "the training loaded nothing"
    load = loads[-1]
    expect = dict(strobe=window.strobe, frac=window.frac, width=window.width, kref_e=window.kref_e,
                  kref_l=window.kref_l, kref_ok=1)
    seen = {key: load[key] for key in expect}
    assert seen == expect, f"training load {seen}, step 5 gives {expect}"


def step_reads(long_reads):
    """16-byte reads of steps 1 and 2, of step 3 and of step 4.

    Steps 1 and 3 read with every deskew code equal, at 16 or, for the neighbouring beats of
    step 1, at 0 or 31. Step 4 reads with the new deskew codes. Step 3 starts its coarse sweep at
    code 0, and its searches stay above code 0 because a window at code 0 fails, so its first read
    is the last one at code 0 and deskew 16.
    """
    home = pack([pm.DESKEW_HOME] * 8, 5)
    uniform = {pack([code] * 8, 5) for code in (pm.DESKEW_HOME, STEP1_NEXT_DESKEW, STEP1_PREV_DESKEW)}
    swept = [b for b in long_reads if b["codes"][1] in uniform]
    confirm = len(long_reads) - len(swept)
    starts = [index for index, b in enumerate(swept) if b["codes"] == (0, home)]
    step3 = starts[-1] if starts else 0
    return step3, len(swept) - step3, confirm


def trained_estimate(window):
    return Estimate(window.strobe, window.frac, window.width, window.kref_e, window.kref_l)


async def full_training(dut, seed, taps, ck_div=0, cs=0, var_lat=0, lat=6, rx_delay=None,
                        refresh_prob=None, shift=None, eye_kwargs=None):
    cfg = [dict(ck_div=ck_div, var_lat=var_lat, lat=lat)] * 2
    env = TrainEnv(dut, seed, tap_ps=float(taps), rx_delay=rx_delay, cfg=cfg,
                   eye_kwargs=eye_kwargs)
    if refresh_prob is not None:
        for device in env.phy.devices:
            device.refresh_prob = refresh_prob
    eye = env.phy.devices[cs].eye
    if shift is not None:
        eye.step_taps = shift(eye)
    assert expected_outcome(eye, ck_div) == TR_OK, "the drawn eye cannot be trained"
    await env.start()
    watch_words(env)
    dut.pd_last_code.value = SENSOR_CODE
    before = len(env.loads)
    end, cycles, since = await env.train(cs)
    reads = env.pattern_bursts(since)
    long_reads = [b for b in reads if b["data_periods"] == LONG_PERIODS]
    dut._log.info(f"training at {taps:.1f} ps, clk/{2 * (1 + ck_div)}: {cycles} cycles, "
                  f"{len(long_reads)} 16-byte and {len(reads) - len(long_reads)} 8-byte pattern "
                  f"reads, taps per CK {end.taps_ck}")
    assert end.ok and end.reason == TR_OK and end.cs == cs, f"training failed, reason {end.reason}"
    assert end.retrained == 0 and end.verified == 0
    worst = check_centred(env, cs)
    dut._log.info(f"worst DQ sample {worst:.2f} taps from its eye centre")
    check_taps_ck(env, end)
    assert env.rxdly_writes and env.rxdly_writes[-1] == env.phy.rx_delay, \
        f"RX_DELAY {env.rxdly_writes}, the PHY returns after {env.phy.rx_delay} cycles"
    early, late = common_window(eye, ck_div)
    assert abs(end.early - early) <= 2 and abs(end.late - late) <= 2, \
        f"common window {end.early}..{end.late}, the model has {early}..{late}"
    live = env.live(cs)
    assert live["valid"] == 1
    window = window_step(env, cs, end, reads, live["deskew"])
    assert window.reason == TR_OK, f"step 5 gives reason {window.reason} for a passed training"
    check_stored(env, cs, 2 * cs + ck_div, align=SENSOR_CODE, window=window)
    check_load(env, before, window)
    check_window(env, cs, window, quiet=eye.edge_noise == 0)
    assert live["early"] < live["strobe"] < live["late"]
    assert end.centre == step4_strobe(end), \
        f"TR_EYE centre {end.centre}, the centre S of its window {end.early}..{end.late} is " \
        f"{step4_strobe(end)}"
    assert reads[-WINDOW_READS:] == [b for b in reads if b["data_periods"] == PROBE_PERIODS] \
        and len(reads) - len(long_reads) == WINDOW_READS, \
        "the training did not end with the 32 8-byte reads of step 5"
    assert len(long_reads) <= BUDGET_LONG_READS, f"{len(long_reads)} 16-byte pattern reads"
    steps = step_reads(long_reads)
    dut._log.info(f"16-byte reads per step: {steps[0]} in steps 1 and 2, {steps[1]} in step 3, "
                  f"{steps[2]} in step 4")
    assert all(count <= bound for count, bound in zip(steps, BUDGET_STEP_READS)), \
        f"16-byte reads per step {steps}, at most {BUDGET_STEP_READS}"
    assert cycles <= BUDGET_CYCLES, f"training took {cycles} cycles"
    env.check_phy()
    env.window = window
    return env, end


@cocotb.test()
async def full_training_28ps(dut):
    await full_training(dut, 1, 28)


@cocotb.test()
async def full_training_40ps(dut):
    await full_training(dut, 2, 40, rx_delay=10)


@cocotb.test()
async def full_training_52ps(dut):
    await full_training(dut, 3, 52, rx_delay=4)


@cocotb.test()
async def full_training_latency_16(dut):
    await full_training(dut, 4, 31, lat=16)


@cocotb.test()
async def full_training_clk4(dut):
    await full_training(dut, 5, 44, ck_div=1, cs=1, lat=8)


@cocotb.test()
async def full_training_previous_beat(dut):
    # At 28 ps the next beat's window ends past code 255 at deskew 0 once the eye sits late, so
    # taps per CK comes from the early edges of the intended and the previous beat.
    def late(eye):
        return 175 - sum(eye.centre_code(bit, 0, 0) for bit in range(8)) / 8
    env, end = await full_training(dut, 7, 28, shift=late)
    eye = env.phy.devices[0].eye
    assert any(shift == -1 for _, _, shift in step1_quiet(eye)[1]), \
        "the next beat fits, so this case does not reach the fallback"


@cocotb.test()
async def train_both_cs(dut):
    # two requests in one write run in CS order, and each CS reads busy until its own end
    cfg = [dict(ck_div=0), dict(ck_div=1)]
    env = TrainEnv(dut, 8, tap_ps=42.0, cfg=cfg)
    await env.start()
    await FallingEdge(dut.clk)
    dut.rg_tr_start.value = 3
    await FallingEdge(dut.clk)
    dut.rg_tr_start.value = 0
    first, second = await env.wait_end(2)
    assert first.ok and first.cs == 0 and second.ok and second.cs == 1
    assert int(dut.tr_busy.value) == 0
    await env.wait_cycles(8)
    for cs in range(2):
        check_centred(env, cs)
    assert [w[1] for w in env.set_writes] == [0, 3], "sets written to the wrong index"
    env.check_phy()


@cocotb.test()
async def full_training_variable_latency(dut):
    env, _ = await full_training(dut, 6, 37, var_lat=1, lat=7, refresh_prob=0.5)
    collided = [b for b in env.phy.bursts if b["long_latency"]]
    assert collided, "no refresh collision during training"


async def failing_training(dut, seed, expect, taps=40, ck_div=0, shift=None, eye_kwargs=None,
                           setup=None, window=False, derived=False):
    """A training that must fail with ``expect`` and leave the live codes and every set alone.

    With ``window`` steps 1 to 4 pass on the model and step 5 gives the failure. With ``derived``
    the caller has drawn ``expect`` from the model itself.
    """
    cfg = [dict(ck_div=ck_div)] * 2
    env = TrainEnv(dut, seed, tap_ps=float(taps), cfg=cfg, eye_kwargs=eye_kwargs)
    eye = env.phy.devices[0].eye
    if shift is not None:
        eye.step_taps = shift(eye)
    if setup:
        setup(env)
    if expect != TIMEOUT and expect != NOT_READY and not derived:
        reason = expected_outcome(eye, ck_div)
        if window and reason == TR_OK:
            reason = window_outcome(eye, ck_div)
        assert reason == expect, f"the model eye gives reason {reason}"
    await env.start()
    # Not VALID, because VALID codes written to an enabled CS queue a window measurement of their own
    deskew = [14, 15, 16, 17, 18, 19, 20, 21]
    await env.load_codes(0, 97, deskew, valid=0)
    stored = set_record(97, deskew, 80, 114, align=5)
    env.sets[ck_div] = stored
    before = env.live(0)
    end, cycles, since = await env.train(0)
    dut._log.info(f"failed training: reason {end.reason} after {cycles} cycles, "
                  f"{len(env.pattern_bursts(since))} pattern reads")
    assert not end.ok and end.reason == expect, f"reason {end.reason}, expected {expect}"
    await env.wait_cycles(20)
    assert env.live(0) == before, "live codes changed by a failed training"
    assert env.sets[ck_div] == stored and not env.set_writes, "a failed training wrote a set"
    env.check_phy()
    return env, end, since


def window_outcome(eye, ck_div):
    """Reason of step 5 on a quiet eye, from its zones alone."""
    deskew, strobe = expected_deskew(eye, ck_div)
    q_e, q_l = zones(strobe, narrowest_window(eye, ck_div))
    if q_e < 0:
        return TRUNC_LOW
    if q_l + 7 > 255:
        return TRUNC_HIGH
    return TR_OK


def centre_code(eye, ck_div, pick):
    return pick(eye.centre_code(bit, ck_div, 0) for bit in range(8))


@cocotb.test()
async def truncated_low(dut):
    # the lowest DQ centre at code 2, so its window covers code 0
    await failing_training(dut, 11, TRUNC_LOW,
                           shift=lambda eye: -(centre_code(eye, 0, min) - 2))


@cocotb.test()
async def truncated_high(dut):
    # the highest DQ centre at code 252, so its window covers code 255
    await failing_training(dut, 12, TRUNC_HIGH, taps=45,
                           shift=lambda eye: 252 - centre_code(eye, 0, max))


@cocotb.test()
async def truncated_high_clk4(dut):
    await failing_training(dut, 13, TRUNC_HIGH, taps=36, ck_div=1,
                           shift=lambda eye: 250 - centre_code(eye, 1, max))


@cocotb.test()
async def window_zone_below_code_0(dut):
    # every DQ window starts at code 3, which step 3 accepts, so the early zone starts below 0
    env, _, since = await failing_training(
        dut, 17, TRUNC_LOW, window=True, eye_kwargs=[dict(edge_noise=0.0, skew=[0] * 8), {}],
        shift=lambda eye: 2.6 - min(eye.window(bit, 0, 0)[0] for bit in range(8)))
    window_reads = [b["codes"][0] for b in env.pattern_bursts(since) if b["data_periods"] == PROBE_PERIODS]
    assert not window_reads, f"window reads at {window_reads} although the early zone starts below code 0"


@cocotb.test()
async def window_zone_above_code_255(dut):
    # every DQ window ends at code 252, so the late zone ends above 255
    env, _, since = await failing_training(
        dut, 18, TRUNC_HIGH, taps=45, window=True,
        eye_kwargs=[dict(edge_noise=0.0, skew=[0] * 8), {}],
        shift=lambda eye: 252.4 - max(eye.window(bit, 0, 0)[1] for bit in range(8)))
    window_reads = [b["codes"][0] for b in env.pattern_bursts(since) if b["data_periods"] == PROBE_PERIODS]
    assert not window_reads, f"window reads at {window_reads} although the late zone ends above code 255"


@cocotb.test()
async def no_common_window(dut):
    skew = [-30, -30, 0, 0, 0, 0, 30, 30]
    await failing_training(dut, 14, NO_WINDOW, taps=52,
                           eye_kwargs=[dict(skew=skew, eye_frac=0.3), {}])


@cocotb.test()
async def deskew_out_of_range(dut):
    skew = [-26, -20, 0, 0, 0, 0, 20, 26]
    await failing_training(dut, 15, DESKEW_RANGE, taps=40, ck_div=1,
                           eye_kwargs=[dict(skew=skew, eye_frac=0.8), {}])


def window_range_quiet(eye, ck_div, shift=0.0):
    """Range rule of step 5 on a noise-free eye after a step 4 that placed the model's deskew
    codes and strobe, with the eye moved ``shift`` taps later between steps 4 and 5: the DQs
    whose edge lies outside its zone, with the zone starts."""
    deskew, strobe = expected_deskew(eye, ck_div)
    q_e, q_l = zones(strobe, narrowest_window(eye, ck_div))
    full = 2 * PROBE_BYTES
    before = eye.step_taps
    eye.step_taps = before + shift
    try:
        def n(bit, code):  # N_i of two 8-byte reads, 16 when the sample takes its own beat
            return full if sample_beat(eye, bit, code, deskew[bit], ck_div) == 0 else 0

        outside = [bit for bit in range(8) if n(bit, q_e) == full or n(bit, q_e + 7) == 0
                   or n(bit, q_l + 7) == full or n(bit, q_l) == 0]
    finally:
        eye.step_taps = before
    return outside, q_e, q_l


WINDOW_STEP_SHIFT = 8.0  # taps the eye moves late once the first read of step 5 has returned


@cocotb.test()
async def window_edge_outside_zone(dut):
    # Steps 3 and 4 bound every DQ's half window to about floor(w/2) - 2 .. floor(w/2) + 4 taps
    # (the confirming sweep fails past t0 + 6), and each DQ is centred before step 5, so with a
    # still eye every edge lands inside its zone. The eye moves 8 taps late once the first window
    # read has returned: every DQ then fails at Q_E + 7 and passes at Q_L + 7.
    kwargs = dict(edge_noise=0.0)
    probe = pm.Eye.strict(random.Random("eye0:20"), tap_ps=40.0, **kwargs)
    assert expected_outcome(probe, 0) == TR_OK, "the model eye does not pass steps 1 to 4"
    still, q_e, q_l = window_range_quiet(probe, 0)
    assert not still and q_e >= 0 and q_l + 7 <= 255, f"DQs {still} outside their zones on a still eye"
    outside, _, _ = window_range_quiet(probe, 0, WINDOW_STEP_SHIFT)
    assert outside == list(range(8)), f"only DQs {outside} outside their zones after the move"

    def move_at_window_step(env):
        async def watch():
            while not any(b["data_periods"] == PROBE_PERIODS for b in env.phy.bursts):
                await FallingEdge(dut.clk)
            env.phy.devices[0].eye.step_taps += WINDOW_STEP_SHIFT
        cocotb.start_soon(watch())

    env, end, since = await failing_training(dut, 20, DESKEW_RANGE, eye_kwargs=[kwargs, {}],
                                             setup=move_at_window_step, derived=True)
    assert end.fail and not end.ok, "the failed training did not raise its fail pulse"
    # the range rule applies once both zones are read: 16 reads at Q_E..Q_E+7, 16 at Q_L..Q_L+7
    window_reads = [b["codes"][0] for b in env.pattern_bursts(since) if b["data_periods"] == PROBE_PERIODS]
    expect = [q + k for q in (q_e, q_l) for k in range(8) for _ in range(2)]
    assert len(window_reads) == WINDOW_READS, \
        f"{len(window_reads)} window reads at {window_reads}, expected {WINDOW_READS}"
    assert window_reads == expect, f"window reads at {window_reads}, expected {expect}"


# ALIGNED NARROW EYE: every DQ window straddles two coarse codes, DQ3's spans exactly those two
ALIGNED_TAP_PS = 52.0
ALIGNED_STEP = 7  # coarse step of step 3 at 52 ps
ALIGNED_HALF = (5.6, 3.51)  # half windows of the other DQs and of DQ3, taps
SQUEEZED_HALF = 3.0  # the other DQs from the window step on
THIN_DQ = 3
THIN_NOISE = 0.5  # jittered edge zone from the window step on, sigma 0.12 tap
THIN_OFFSET = -0.33  # DQ3's sample at S against its centre, a pass rate of about one in four


class FixedBytes:
    """Random source whose bytes are all ``value``, for the bytes around a read's data."""

    def __init__(self, value, source):
        self.value = value
        self.source = source

    def randrange(self, *args):
        return self.value

    def __getattr__(self, name):
        return getattr(self.source, name)


@cocotb.test()
async def window_step_no_window(dut):
    # The window step's zones share code S only when step 3's narrowest window is 7 codes or less,
    # so step 5 can see an empty common window only then. At 52 ps the coarse step is 7: DQ3 passes
    # exactly at two coarse codes, which makes w = 7 and puts both zones on code S. Once the first
    # window read is back, DQ3 narrows to a single jittered point just below S that passes about a
    # quarter of its bytes, so its early edge ends up above its late one. A sample outside the window
    # takes the neighbouring beat, which for the first and last byte of a read lies outside its data,
    # so those bytes are set to miss the pattern: 0x00 before byte 0 (0xFF) and 0xFF after byte 7.
    kwargs = dict(edge_noise=0.0, skew=[0.0] * 8)
    env = TrainEnv(dut, 62, tap_ps=ALIGNED_TAP_PS, eye_kwargs=[kwargs, {}])
    eye = env.phy.devices[0].eye
    beat = eye.beat_taps(0)
    assert all(int(spread // 8) == ALIGNED_STEP for spread in (beat - 1.5, beat + 1.5)), \
        f"{beat:.1f} taps per beat give a coarse step other than {ALIGNED_STEP}"
    centre = eye.centre_code(0, 0, 0)
    target = ALIGNED_STEP * round((centre - 3.5) / ALIGNED_STEP) + 3.5
    eye.step_taps = target - centre
    eye.dq_eye_frac = [2 * ALIGNED_HALF[0] / beat] * 8
    eye.dq_eye_frac[THIN_DQ] = 2 * ALIGNED_HALF[1] / beat
    assert expected_outcome(eye, 0) == TR_OK and narrowest_window(eye, 0) == ALIGNED_STEP, \
        "the aligned eye does not pass steps 1 to 4 with w = 7"
    strobe = int(target - 0.5)
    q_e, q_l = zones(strobe, ALIGNED_STEP)
    assert (q_e + ZONE_CODES - 1, q_l) == (strobe, strobe) and q_e >= 0 and q_l + ZONE_CODES - 1 <= 255

    async def squeeze():
        while not any(b["data_periods"] == PROBE_PERIODS for b in env.phy.bursts):
            await FallingEdge(dut.clk)
        first = next(b for b in env.phy.bursts if b["data_periods"] == PROBE_PERIODS)
        code = first["codes"][1] >> (5 * THIN_DQ) & 0x1F
        eye.dq_eye_frac = [2 * SQUEEZED_HALF / beat] * 8
        eye.dq_eye_frac[THIN_DQ] = 0.0
        eye.skew[THIN_DQ] += eye.position(THIN_DQ, strobe, code, 0, env.phy.cycle) - THIN_OFFSET
        eye.set_edges("jitter")
        eye.edge_noise = THIN_NOISE
        env.phy.devices[0].rng = FixedBytes(0x00, env.phy.devices[0].rng)
        env.phy.rng = FixedBytes(0xFF, env.phy.rng)

    await env.start()
    watch_words(env)
    before = env.live(0)
    cocotb.start_soon(squeeze())
    end, cycles, since = await env.train(0)
    reads = env.pattern_bursts(since)
    window_reads = [b for b in reads if b["data_periods"] == PROBE_PERIODS]
    dut._log.info(f"training on the aligned eye: reason {end.reason} after {cycles} cycles, "
                  f"{len(window_reads)} window reads from {[b['codes'][0] for b in window_reads[:1]]}")
    assert window_reads, "no window read, although the model passes steps 1 to 4"
    deskew = [window_reads[0]["codes"][1] >> (5 * bit) & 0x1F for bit in range(8)]
    window = expected_window(env.word_log, window_reads, strobe, deskew, ALIGNED_STEP)
    assert window.complete and [tuple(b["codes"]) for b in window_reads] == window.codes, \
        f"window reads {[tuple(b['codes']) for b in window_reads]}, expected {window.codes}"
    thin = window.edges[THIN_DQ] if window.edges else None
    assert window.reason == NO_WINDOW, \
        f"the model's step 5 gives reason {window.reason} (DQ{THIN_DQ} edges {thin}), not NO_WINDOW"
    dut._log.info(f"model: early {window.early / 256:.3f}, late {window.late / 256:.3f}, DQ{THIN_DQ} {thin}")
    assert not end.ok and end.fail and end.reason == NO_WINDOW, \
        f"training ended with ok {end.ok} and reason {end.reason}, step 5 has no common window"
    await env.wait_cycles(20)
    assert env.live(0) == before, f"live codes {env.live(0)} after a failed training, before {before}"
    assert not env.set_writes, "a failed training wrote a set"
    env.check_phy()


@cocotb.test()
async def no_taps_per_ck(dut):
    # an eye so narrow that no DQ ever passes
    await failing_training(dut, 16, NO_CK, eye_kwargs=[dict(eye_frac=0.0, edge_noise=0.0), {}])


@cocotb.test()
async def rwds_timeout(dut):
    def silent(env):
        env.phy.devices[0].no_rwds = True
    await failing_training(dut, 17, TIMEOUT, setup=silent)


@cocotb.test()
async def not_ready(dut):
    def disabled(env):
        env.cfg[0].en = 0
    env, _, since = await failing_training(dut, 18, NOT_READY, setup=disabled)
    assert not env.pattern_bursts(since), "a disabled CS got pattern reads"


# SHORT VERIFY
async def wake_verify(env, cs):
    dut = env.dut
    watch_words(env)
    env.phy.check_probe_codes = True
    before = len(env.ends)
    since = env.phy.cycle
    await env.request_verify(1 << cs)
    done, fail, bad = env.vf_done.pop(0)
    assert done == 1 << cs
    assert len(env.ends) == before + 1
    return env.ends[-1], fail, bad, env.pattern_bursts(since)


# The verify tests run without the random zone at the window edges, so that a read at a given
# code passes or fails as the model's window says and each case has one expected outcome.
QUIET = [dict(edge_noise=0.0), dict(edge_noise=0.0)]
# A wider eye than the strict one, so that a move of 7 taps keeps the trained codes' deskew in range
WIDE_QUIET = [dict(edge_noise=0.0, eye_frac=0.8), {}]


def check_verify(env, end, reads, estimate, deskew, loads_before, drift_before):
    """The verify read, moved and ended as the rules give for the data the PHY returned.

    ``estimate`` is the tracker's view when the verify started, and the model moves it.
    """
    expect = expected_verify(env.word_log, reads, estimate, deskew)
    count = len(expect.codes)
    assert expect.complete, f"the verify stopped after {len(reads)} reads, the rules ask for more"
    assert count <= VERIFY_READS
    seen = [tuple(b["codes"]) for b in reads[:count]]
    assert seen == expect.codes, f"verify read codes {seen}, expected {expect.codes}"
    assert all(b["data_periods"] == PROBE_PERIODS for b in reads[:count]), \
        f"verify read data periods {[b['data_periods'] for b in reads[:count]]}"
    moves = [load["move"] for load in env.loads[loads_before:] if load["shift"]]
    assert moves == expect.moves, f"verify moves {moves}, expected {expect.moves} (1/256 tap)"
    env.dut._log.info(f"verify: {expect.rounds} rounds, moves {[m / 256 for m in expect.moves]} taps, "
                      f"{expect.taps} whole taps into S, eye {expect.eye / 256:.2f} taps, "
                      f"centre pass {expect.centre_pass}")
    if expect.passed:
        assert end.ok and end.verified == 1 and end.retrained == 0, "the verify did not pass"
        assert len(reads) == count, "pattern reads after a passed verify"
        live = env.live(0)
        assert {key: live[key] for key in expect.final} == expect.final, \
            f"live codes {live}, expected {expect.final}"
        assert live["deskew"] == deskew
        assert env.drift(0) == drift_before + expect.taps, \
            f"R {drift_before} -> {env.drift(0)}, the verify took {expect.taps} taps into S"
    else:
        assert end.retrained == 1 and end.verified == 0, "no retraining after a failed verify"
        assert len(reads) > count, "no full training after the failed verify"
    return expect


def set_estimate(record, drift):
    """The tracker's view after a load of ``record`` (fields) with the drift term at ``drift``."""
    strobe = min(255, max(0, record["strobe"] + drift - signed(record["drift"], 9)))
    if record["ref_ok"]:
        return Estimate(strobe, record["frac"], record["width"], record["kref_e"], record["kref_l"])
    return Estimate(strobe, record["frac"], record["width"])


async def train_and_measure(env, cs):
    """A training through TRAIN.START, with step 5 taken by the model from its reads."""
    watch_words(env)
    end, _, since = await env.train(cs)
    assert end.ok, f"training failed, reason {end.reason}"
    window = window_step(env, cs, end, env.pattern_bursts(since), env.live(cs)["deskew"])
    env.window = window
    return end, window


@cocotb.test()
async def wake_verify_pass(dut):
    env, _ = await full_training(dut, 21, 40, eye_kwargs=QUIET)
    deskew = env.live(0)["deskew"]
    before, drift = len(env.loads), env.drift(0)
    end, fail, bad, reads = await wake_verify(env, 0)
    expect = check_verify(env, end, reads, trained_estimate(env.window), deskew, before, drift)
    assert expect.passed and not fail and not bad, "the verify of freshly trained codes failed"
    env.check_phy()


def check_followed(env, expect, move):
    assert expect.passed, "the verify did not follow the moved eye"
    assert expect.rounds > 1, "the move fitted one ladder, so this case checks no second round"
    assert abs(expect.taps - move) <= 1, \
        f"the verify took {expect.taps} taps into S for an eye moved {move}"
    check_centred(env, 0, tol=CENTRE_TOL + 1)


async def verify_shift(dut, seed, move):
    """The eye moves by ``move`` taps, more than the ladder spans, after the training measured
    both references, and the rounds follow it."""
    env, _ = await full_training(dut, seed, 40, eye_kwargs=WIDE_QUIET)
    deskew = env.live(0)["deskew"]
    before, drift = len(env.loads), env.drift(0)
    env.phy.devices[0].eye.step_taps += move
    end, fail, bad, reads = await wake_verify(env, 0)
    expect = check_verify(env, end, reads, trained_estimate(env.window), deskew, before, drift)
    assert not fail
    check_followed(env, expect, move)
    env.check_phy()


@cocotb.test()
async def wake_verify_shifts_late(dut):
    await verify_shift(dut, 22, 7)


@cocotb.test()
async def wake_verify_shifts_early(dut):
    await verify_shift(dut, 24, -7)


def measured_window(env, reads, strobe, deskew, early, late):
    """Step 5 by the model over the reads of a window measurement at ``strobe`` and ``deskew``, its zones
    placed from the edge estimates ``early`` and ``late`` the tracker held."""
    assert len(reads) == WINDOW_READS and all(b["data_periods"] == PROBE_PERIODS for b in reads), \
        f"measurement reads of {[b['data_periods'] for b in reads]} data periods, expected {WINDOW_READS} " \
        f"of {PROBE_PERIODS}"
    starts = early - 4, late - 3
    window = expected_window(env.word_log, reads, strobe, deskew, None, zone_starts=starts)
    seen = [tuple(b["codes"]) for b in reads]
    assert window.complete and seen == window.codes, f"measurement read codes {seen}, expected {window.codes}"
    env.dut._log.info(f"measurement at strobe {strobe}: zones from {starts[0]} and {starts[1]}, edge estimates "
                      f"{early} and {late}, centre {window.centre / 256:.3f}, width {window.width / 256:.3f}")
    return window


async def verify_shift_measured(dut, seed, move):
    """The same move after a switch onto a set without references. The switch measures the window at the
    set's codes in place of the verify and takes both references, and the wake's rounds then follow the
    move against them."""
    env, _ = await full_training(dut, seed, 40, eye_kwargs=WIDE_QUIET)
    await switch(env, 0, 0, 1)
    stored = set_fields(env.sets[0])
    env.sets[0] = set_record(stored["strobe"], stored["deskew"], stored["early"], stored["late"],
                             align=stored["align"], drift=signed(stored["drift"], 9),
                             frac=stored["frac"], width=stored["width"])
    before, drift = len(env.loads), env.drift(0)
    end, reads = await switch(env, 0, 1, 0)
    loaded = set_estimate(stored, drift)
    window = measured_window(env, reads, loaded.strobe, stored["deskew"], code_of(loaded.early),
                             code_of(loaded.late))
    strobe = loaded.strobe
    assert window.reason == TR_OK, f"the model's window step gives reason {window.reason} on the unmoved eye"
    assert end.ok and end.verified == 1 and end.retrained == 0, \
        f"a passed measurement ended with ok {end.ok}, verified {end.verified}, retrained {end.retrained}"
    check_load(env, before, window)
    assert env.drift(0) == drift + window.strobe - strobe, \
        f"R {drift} -> {env.drift(0)}, the measurement moved S from {strobe} to {window.strobe}"

    before, drift = len(env.loads), env.drift(0)
    env.phy.devices[0].eye.step_taps += move
    end, fail, bad, reads = await wake_verify(env, 0)
    expect = check_verify(env, end, reads, trained_estimate(window), stored["deskew"], before, drift)
    assert not fail
    check_followed(env, expect, move)
    env.check_phy()


@cocotb.test()
async def wake_verify_shifts_late_measured(dut):
    await verify_shift_measured(dut, 22, 7)


@cocotb.test()
async def wake_verify_shifts_early_measured(dut):
    await verify_shift_measured(dut, 24, -7)


@cocotb.test()
async def wake_verify_retrains(dut):
    env, _ = await full_training(dut, 23, 40)
    old = env.live(0)
    drift = env.drift(0)
    env.phy.devices[0].eye.step_taps += 40
    before = len(env.loads)
    end, fail, bad, reads = await wake_verify(env, 0)
    expect = check_verify(env, end, reads, trained_estimate(env.window), old["deskew"], before, drift)
    assert not expect.passed, "the verify passed an eye moved by 40 taps"
    assert end.ok and end.retrained == 1 and end.verified == 0, "no retraining after the verify"
    assert fail == 1 and bad == 0
    check_centred(env, 0)
    # the retraining replaced the moved strobe, so its move counts into R after the verify's
    moved_strobe = old["strobe"] + expect.taps
    drift += expect.taps
    new = env.live(0)
    move = new["strobe"] - moved_strobe
    training = [load for load in env.loads[before:] if not load["shift"]]
    assert training[0]["drift_add"] == move
    assert env.drift(0) == drift + move, f"R {drift} -> {env.drift(0)}, strobe moved {move}"
    assert set_fields(env.sets[0])["drift"] == env.drift(0) & 0x1FF, \
        "the set written by the retraining does not hold R after the move"
    env.check_phy()


@cocotb.test()
async def wake_verify_after_applied_offset(dut):
    """A wake whose predicted offset matches the eye's move reads only the centre and both sides."""
    move = 6
    env = TrainEnv(dut, 75, tap_ps=40.0, eye_kwargs=QUIET)
    await env.start()
    cocotb.start_soon(env.predictor())
    dut.pd_en.value = 1
    dut.pd_last_code.value = SENSOR_CODE
    _, window = await train_and_measure(env, 0)
    await env.wait_cycles(40)
    assert env.ref_requests, "the load did not ask for the reference of ALIGN"
    deskew = env.live(0)["deskew"]
    drift = env.drift(0)
    before = len(env.loads)

    # the eye moves by the predicted amount while the device sleeps
    env.phy.devices[0].eye.step_taps += move
    await env.predict(0x300, move)
    await env.wait_cycles(8)
    assert env.pending(0) == move, f"pending {env.pending(0)}, expected {move}"

    # the wake applies the whole pending offset, then verifies
    await env.pulse("pm_apply", 1)
    estimate = trained_estimate(window)
    assert estimate.apply(256 * move) == 0, "the model's apply took loop taps from F0"
    end, fail, bad, reads = await wake_verify(env, 0)
    expect = check_verify(env, end, reads, estimate, deskew, before, drift)
    assert expect.passed and not fail and not bad
    assert expect.rounds == 1 and expect.taps == 0, \
        f"the offset matched the eye, yet the verify moved it by {expect.taps} taps"
    assert env.drift(0) == drift, "the predicted move counted into R"
    env.check_phy()


@cocotb.test()
async def wake_verify_cut_read(dut):
    """A verify probe cut at the CS# limit fails the verify at once, and the retraining runs."""
    env, _ = await full_training(dut, 34, 40, eye_kwargs=QUIET)
    first = trained_estimate(env.window).probe_code(False)
    env.cfg[0].cs_max = 24
    env.apply_cfg()
    end, fail, bad, reads = await wake_verify(env, 0)
    assert reads and reads[0]["data_periods"] < PROBE_PERIODS, "the first probe was not cut"
    assert reads[0]["codes"][0] == first, \
        f"the first probe at {reads[0]['codes'][0]}, E + K_E of the training gives {first}"
    # every read of the retraining is cut as well, so it counts as failing and step 1 finds no CK
    assert len(reads) > 1 and reads[1]["codes"][1] == pm.DESKEW_RESET, \
        "the verify read on after its cut probe"
    assert end.verified == 0 and end.retrained == 1 and fail == 1
    assert not end.ok and end.reason == NO_CK, f"retraining with every read cut ended {end.reason}"
    env.check_phy()


@cocotb.test()
async def switch_verify_narrow_eye(dut):
    """A set with edges 4 taps apart, loaded onto an eye that closed to 5 taps, fails on its width."""
    env, _ = await full_training(dut, 33, 40, eye_kwargs=QUIET)
    await switch(env, 0, 0, 1)
    stored = set_fields(env.sets[0])
    # The set keeps its references, since a set without them is measured instead of verified
    env.sets[0] = set_record(stored["strobe"], stored["deskew"], stored["strobe"] - 2,
                             stored["strobe"] + 2, align=stored["align"],
                             drift=signed(stored["drift"], 9), kref_e=stored["kref_e"],
                             kref_l=stored["kref_l"], ref_ok=1)
    eye = env.phy.devices[0].eye
    eye.eye_frac = 5 / eye.beat_taps(0)
    before, drift = len(env.loads), env.drift(0)
    end, reads = await switch(env, 0, 1, 0)
    estimate = set_estimate(set_fields(env.sets[0]), drift)
    expect = check_verify(env, end, reads, estimate, stored["deskew"], before, drift)
    assert expect.settled and expect.eye < 8 * 256 and expect.centre_pass is None, \
        f"the rounds measured an eye of {expect.eye / 256:.2f} taps, so no width check ran"
    env.check_phy()


# RATIO SWITCH
async def switch(env, cs, old, new):
    dut = env.dut
    watch_words(env)
    env.phy.check_probe_codes = True
    env.cfg[cs].ck_div = new
    env.apply_cfg()
    before = len(env.ends)
    since = env.phy.cycle
    await FallingEdge(dut.clk)
    dut.cm_sw_cs.value = cs
    dut.cm_sw_old_ratio.value = old
    dut.cm_sw_new_ratio.value = new
    dut.cm_sw_req.value = 1
    done = env.sw_done
    while env.sw_done == done:
        await FallingEdge(dut.clk)
    dut.cm_sw_req.value = 0
    await env.wait_cycles(4)
    assert len(env.ends) == before + 1
    return env.ends[-1], env.pattern_bursts(since)


@cocotb.test()
async def ratio_switch_and_back(dut):
    env, _ = await full_training(dut, 31, 34, eye_kwargs=QUIET)
    at_half = env.live(0)

    # no valid set at clk/4, so the switch trains there and reports neither path bit
    end, reads = await switch(env, 0, 0, 1)
    assert end.ok and len(reads) > VERIFY_READS, "switch to a ratio without a set did not train"
    assert end.retrained == 0 and end.verified == 0, \
        f"plain training after a switch reported verified {end.verified}, retrained {end.retrained}"
    check_centred(env, 0)
    back = set_fields(env.sets[0])
    assert back["valid"] == 1 and back["strobe"] == at_half["strobe"] \
        and back["deskew"] == at_half["deskew"], "codes of clk/2 not written back"
    assert back["align"] == SENSOR_CODE, "write-back ALIGN is not the current sensor code"
    # tracking is off, so the tracker's view is still the one the training loaded
    window = env.window
    expect = dict(early=window.early_code, late=window.late_code, kref_e=window.kref_e,
                  kref_l=window.kref_l, frac=window.frac, width=window.width, ref_ok=1)
    seen = {key: back[key] for key in expect}
    assert seen == expect, f"write-back of the clk/2 set {seen}, the training loaded {expect}"
    check_stored(env, 0, 1, align=SENSOR_CODE)
    at_quarter = env.live(0)

    # both sets valid from here, so the switch back only loads and verifies
    before, drift = len(env.loads), env.drift(0)
    end, reads = await switch(env, 0, 1, 0)
    assert end.ok and end.verified == 1 and end.retrained == 0, "switch back retrained"
    assert len(reads) <= VERIFY_READS, f"{len(reads)} pattern reads for a set load"
    check_verify(env, end, reads, set_estimate(back, drift), back["deskew"], before, drift)
    check_centred(env, 0)
    assert set_fields(env.sets[1])["strobe"] == at_quarter["strobe"]
    env.check_phy()


@cocotb.test()
async def ratio_switch_drift(dut):
    # A set stored with DRIFT -3 while the live drift is 0 loads 3 taps later than stored
    env, _ = await full_training(dut, 32, 40, eye_kwargs=QUIET)
    await switch(env, 0, 0, 1)
    stored = set_fields(env.sets[0])
    env.sets[0] = set_record(stored["strobe"], stored["deskew"], stored["early"], stored["late"],
                             align=0x155, drift=-3, kref_e=stored["kref_e"],
                             kref_l=stored["kref_l"], frac=stored["frac"], width=stored["width"],
                             ref_ok=stored["ref_ok"])
    before = len(env.loads)
    end, reads = await switch(env, 0, 1, 0)
    load = {key: value for key, value in env.loads[before].items() if key != "move"}
    assert load == dict(cs=0, strobe=stored["strobe"] + 3, deskew=stored["deskew"], align=0x155,
                        drift_add=0, shift=0, frac=stored["frac"], width=stored["width"],
                        kref_e=stored["kref_e"], kref_l=stored["kref_l"],
                        kref_ok=stored["ref_ok"]), \
        f"set load {load}, stored {stored}"
    assert end.ok and end.retrained == 0, "the moved set did not verify"
    env.check_phy()


@cocotb.test()
async def training_holds_traffic(dut):
    # CS 1 keeps the default eye, so its traffic reads right with the reset codes
    env = TrainEnv(dut, 41, eye=["strict", "default"], tap_ps=38.0)
    await env.start()
    await env.load_codes(1, 0, [16] * 8)
    # queue a read of the other CS while the training runs
    train = cocotb.start_soon(env.train(0))
    await env.wait_cycles(300)
    await FallingEdge(dut.clk)
    dut.enq_valid.value = 1
    dut.enq_write.value = 0
    dut.enq_cs.value = 1
    dut.enq_addr.value = 0x100
    dut.enq_len.value = 31
    while True:
        await Timer(1, unit="ns")
        ready = int(dut.enq_ready.value)
        await FallingEdge(dut.clk)
        if ready:
            break
    dut.enq_valid.value = 0
    end, _, since = await train
    assert end.ok
    await env.wait_cycles(600)
    pattern = env.pattern_bursts(since)
    traffic = [b for b in env.phy.bursts if b["cmd"] == pm.CMD_RD and b["start"] >= since]
    assert len(traffic) == 1, f"{len(traffic)} traffic bursts"
    assert traffic[0]["start"] > pattern[-1]["end"], "traffic ran while the training held the channel"
    device = env.phy.devices[1]
    expect = [int.from_bytes(device.read_bytes(0x100 + 8 * k, 8), "little") for k in range(4)]
    assert env.rb_words == expect, "traffic read after training returned wrong data"
    env.check_phy()


# RANDOM DRAWS
def random_training(index):
    async def run(dut):
        rng = random.Random(1000 + index)
        taps = rng.uniform(28.0, 52.0)
        ck_div = rng.randrange(2)
        var_lat = rng.randrange(2)
        lat = rng.randint(3, 16)
        await full_training(dut, 1000 + index, taps, ck_div=ck_div, cs=rng.randrange(2),
                            var_lat=var_lat, lat=lat, refresh_prob=0.3)
    run.__name__ = run.__qualname__ = f"random_training_{index}"
    return cocotb.test()(run)


for _index in range(8):
    globals()[f"random_training_{_index}"] = random_training(_index)


# INTERPLAY WITH PROBES AND SLEEP
def split_training(reads):
    """The reads of one training, its 16-byte reads and the window reads after the last of them,
    and the 8-byte reads outside it, which are tracker probes."""
    last = max((index for index, b in enumerate(reads) if b["data_periods"] == LONG_PERIODS),
               default=None)
    if last is None:
        return [], list(reads)
    window = reads[last + 1:last + 1 + WINDOW_READS]
    training = [b for b in reads[:last + 1] if b["data_periods"] == LONG_PERIODS] + window
    ids = {id(b) for b in training}
    return training, [b for b in reads if id(b) not in ids and b["data_periods"] == PROBE_PERIODS]


@cocotb.test()
async def training_stops_probes(dut):
    env, _ = await full_training(dut, 51, 40)
    dut.cfg_trk_period.value = 150 | (150 << 16)
    dut.cfg_trk_starve.value = 8192 | (8192 << 16)
    dut.cfg_trk_min_eye.value = 4 | (4 << 8)
    await env.wait_cycles(4)
    dut.cfg_trk_en.value = 3
    await env.wait_cycles(1500)
    assert [b for b in env.phy.bursts if b["cmd"] == pm.CMD_PAT_RD and b["data_periods"] == PROBE_PERIODS], \
        "the tracker sent no probe, so this case checks nothing"
    end, cycles, since = await env.train(0)
    assert end.ok, f"training with tracking on failed, reason {end.reason}"
    reads = env.pattern_bursts(since)
    training, probes = split_training(reads)
    inside = [b for b in probes if training[0]["start"] < b["start"] < training[-1]["end"]]
    assert not inside, f"{len(inside)} probes ran inside the training"
    await env.wait_cycles(1500)
    _, probes = split_training(env.pattern_bursts(since))
    after = [b for b in probes if b["start"] > training[-1]["end"]]
    assert after, "probes did not resume after the training"
    dut.cfg_trk_en.value = 0
    env.check_phy()


@cocotb.test()
async def training_waits_for_wake(dut):
    env = TrainEnv(dut, 52, tap_ps=45.0)
    await env.start()
    dut.pm_hold.value = 1
    dut.pm_block.value = 1
    await env.pulse("rg_tr_start", 1)
    await env.wait_cycles(800)
    assert not env.ends and not env.phy.bursts, "training ran while its CS was asleep"
    assert int(dut.tr_busy.value) & 1, "the queued request does not read busy"
    dut.pm_block.value = 0
    await env.wait_cycles(200)
    assert not env.phy.bursts, "training ran before the wake ended"
    dut.pm_hold.value = 0
    first, = await env.wait_end(1)
    assert first.ok and first.cs == 0
    env.check_phy()


# EDGE ESTIMATES AND DESKEW
@cocotb.test()
async def edges_from_window(dut):
    # Without the random zone step 5 places every DQ edge within half a tap of the model's own
    skew = [-9, -4, 0, 3, 5, 8, -2, 9]
    env, _ = await full_training(dut, 61, 36, eye_kwargs=[dict(edge_noise=0.0, skew=skew), {}])
    eye = env.phy.devices[0].eye
    window = env.window
    deskew = env.live(0)["deskew"]
    half = eye.half_width(0)
    centres = [eye.centre_code(bit, 0, env.phy.cycle, deskew[bit]) for bit in range(8)]
    for bit, (early, late) in enumerate(window.edges):
        assert abs(early / 256 - (centres[bit] - half)) <= 0.5 + ROUNDING and \
            abs(late / 256 - (centres[bit] + half)) <= 0.5 + ROUNDING, \
            f"DQ{bit} edges {early / 256:.3f}..{late / 256:.3f}, the model's window " \
            f"{centres[bit] - half:.3f}..{centres[bit] + half:.3f}"
    width = min(centres) - max(centres) + 2 * half
    assert abs(window.width / 256 - width) <= 1 + ROUNDING, \
        f"measured width {window.width / 256:.3f}, the model's common window {width:.3f}"


@cocotb.test()
async def confirm_sweep_clamped(dut):
    # DQ0 and DQ7 skewed so far apart that their deskew codes land 2 taps from either end
    skew = [14, 0, 0, 0, 0, 0, 0, -14]
    eye_kwargs = [dict(edge_noise=0.0, skew=skew), {}]
    env = TrainEnv(dut, 62, tap_ps=40.0, eye_kwargs=eye_kwargs)
    eye = env.phy.devices[0].eye
    assert expected_outcome(eye, 0) == TR_OK
    deskew, centre = expected_deskew(eye, 0)
    assert deskew[0] <= 3 and deskew[7] >= 28, f"deskew {deskew} not near the range ends"

    # Offsets of the confirming sweep and the edges each DQ shows there, by the model's pick
    first = max(0, narrowest_window(eye, 0) // 2 - 2)
    expect_codes = []
    edges = []
    for side in (-1, 1):
        side_edges = []
        for bit in range(8):
            last = first
            while sample_beat(eye, bit, centre + side * (last + 1), deskew[bit], 0) == 0:
                last += 1
            assert sample_beat(eye, bit, centre + side * first, deskew[bit], 0) == 0
            side_edges.append(2 * last + 1)
        edges.append(side_edges)
        end = (max(side_edges) + 1) // 2
        expect_codes += [centre + side * t for t in range(first, end + 1) for _ in range(3)]
    final = [deskew[bit] + (edges[0][bit] - edges[1][bit] + 2) // 4 for bit in range(8)]

    await env.start()
    end, _, since = await env.train(0)
    assert end.ok, f"training failed, reason {end.reason}"
    reads = [b for b in env.pattern_bursts(since) if b["data_periods"] == 8]
    confirm = reads[-len(expect_codes):]
    assert [b["codes"][0] for b in confirm] == expect_codes, \
        f"confirm strobes {[b['codes'][0] for b in confirm]}, expected {expect_codes}"
    assert all(b["codes"][1] == pack(deskew, 5) for b in confirm), "confirm reads without the step-4 deskew codes"
    assert reads[-len(expect_codes) - 1]["codes"][1] == pm.DESKEW_RESET, "more confirm reads than expected"
    live = env.live(0)
    assert step4_strobe(end) == centre and live["deskew"] == final, \
        f"step-4 strobe {step4_strobe(end)} and live deskew {live['deskew']}, expected {centre} {final}"
    check_centred(env, 0)
    env.check_phy()


# ALIGN, RATIO AND SET INDEX TAKEN AT THE START
@cocotb.test()
async def align_at_step3(dut):
    # CS 0 runs at clk/4, so step 3 starts with the first read at clk/4 on the PHY
    cfg = [dict(ck_div=1), dict(ck_div=1)]
    env = TrainEnv(dut, 63, tap_ps=44.0, cfg=cfg)
    await env.start()
    dut.pd_last_code.value = 0x011
    train = cocotb.start_soon(env.train(0))
    while not env.phy.bursts:
        await FallingEdge(dut.clk)
    dut.pd_last_code.value = 0x122
    while not (int(dut.phy_ck_div.value) and not int(dut.phy_cs_n.value) & 1):
        await FallingEdge(dut.clk)
    dut.pd_last_code.value = 0x233
    end, _, _ = await train
    assert end.ok
    record = check_stored(env, 0, 1, align=0x122)
    assert env.loads[-1]["align"] == 0x122, "the tracker got another ALIGN than the set"
    assert record["strobe"] == env.live(0)["strobe"]
    env.check_phy()


@cocotb.test()
async def training_keeps_ratio(dut):
    # A ratio change during the training reaches neither its reads nor the set index
    cfg = [dict(ck_div=1), dict(ck_div=1)]
    env = TrainEnv(dut, 64, tap_ps=40.0, cfg=cfg)
    await env.start()
    train = cocotb.start_soon(env.train(0))
    while not (int(dut.phy_ck_div.value) and not int(dut.phy_cs_n.value) & 1):
        await FallingEdge(dut.clk)
    changed = env.phy.cycle
    env.cfg[0].ck_div = 0
    env.apply_cfg()
    end, _, _ = await train
    assert end.ok
    later = [b for b in env.pattern_bursts(changed) if b["start"] > changed]
    assert later and all(b["ck_div"] == 1 for b in later), "reads left clk/4 after the change"
    assert [w[1] for w in env.set_writes] == [1], "the set of the ratio at the start not written"
    env.check_phy()


@cocotb.test()
async def busy_while_queued(dut):
    env = TrainEnv(dut, 65, tap_ps=40.0)
    await env.start()
    train = cocotb.start_soon(env.train(0))
    await env.wait_cycles(200)

    # a wake verify of CS 1 waits behind the training and reads busy all along
    dut.pm_vf_req.value = 2
    await env.wait_cycles(2)
    mark = len(env.busy)
    while not env.vf_done:
        await FallingEdge(dut.clk)
    dut.pm_vf_req.value = 0
    assert all(busy & 2 for busy in env.busy[mark:-1]), "CS 1 not busy while its verify waited"
    done, fail, bad = env.vf_done.pop(0)
    assert done == 2 and not fail and not bad
    end, _, _ = await train
    assert end.ok and end.cs == 0
    await env.wait_cycles(4)
    assert int(dut.tr_busy.value) == 0

    # a ratio switch of CS 1 reads busy from its request to its end
    env.cfg[1].ck_div = 1
    env.apply_cfg()
    await FallingEdge(dut.clk)
    dut.cm_sw_cs.value = 1
    dut.cm_sw_old_ratio.value = 0
    dut.cm_sw_new_ratio.value = 1
    dut.cm_sw_req.value = 1
    await env.wait_cycles(2)
    mark = len(env.busy)
    done = env.sw_done
    while env.sw_done == done:
        await FallingEdge(dut.clk)
    dut.cm_sw_req.value = 0
    assert all(busy & 2 for busy in env.busy[mark:-1]), "CS 1 not busy during its switch"
    await env.wait_cycles(4)
    assert int(dut.tr_busy.value) == 0
    env.check_phy()


@cocotb.test()
async def measurement_queue(dut):
    """Codes written after a reset, while W is 0, queue no measurement, so the CS never reads busy and no pattern
    read goes out. Once a training has taken W, VALID codes written to that CS while the other CS trains queue a
    measurement, which waits behind the training like a queued training and reads busy all along, and then runs."""
    env = TrainEnv(dut, 71, tap_ps=40.0)
    await env.start()
    mark = len(env.busy)
    await env.load_codes(0, 97, [16] * 8)
    await env.wait_cycles(200)
    assert not any(busy & 1 for busy in env.busy[mark:]), "codes written with W = 0 made CS 0 busy"
    assert not env.ends and not [b for b in env.phy.bursts if b["cmd"] == pm.CMD_PAT_RD], \
        "codes written with W = 0 were measured"

    end, _, _ = await env.train(0)
    assert end.ok and end.cs == 0, f"training of CS 0 failed, reason {end.reason}"
    codes = env.live(0)
    train = cocotb.start_soon(env.train(1))
    await env.wait_cycles(200)
    since = env.phy.cycle
    await env.load_codes(0, codes["strobe"], codes["deskew"])
    mark = len(env.busy)
    end, _, _ = await train
    assert end.ok and end.cs == 1, f"training of CS 1 failed, reason {end.reason}"
    assert all(busy & 1 for busy in env.busy[mark:]), "CS 0 not busy while its measurement waited"
    for _ in range(20000):
        if not int(dut.tr_busy.value) & 1:
            break
        await FallingEdge(dut.clk)
    assert not int(dut.tr_busy.value) & 1, "CS 0 still busy 20,000 cycles after the training of CS 1"
    assert [b for b in env.pattern_bursts(since) if b["cs"] == 0], "the queued measurement did not run"
    env.check_phy()


MEASURE_WAIT = 8  # cycles the measurement job waits for the tracker to show a firmware write


async def watch_engine(dut, trace):
    """Per cycle: the firmware write strobes, the engine holding a CS and its read request."""
    while True:
        await FallingEdge(dut.clk)
        trace.append((int(dut.rg_code_we.value), int(dut.u_train.tr_hold.value),
                      int(dut.u_train.tr_op_valid.value)))


@cocotb.test()
async def fw_write_waits_for_estimates(dut):
    """Firmware writes codes twice in consecutive cycles, the second time back to the trained ones, so that
    the second write meets the engine taking the measurement the first one queued. The zones must come from
    the edge estimates of the second write. The job waits 8 cycles and passes its decision state before the
    window asks for its first read."""
    env, _ = await full_training(dut, 21, 40, eye_kwargs=QUIET)
    live = env.live(0)
    strobe, deskew = live["strobe"], live["deskew"]
    trace = []
    watcher = cocotb.start_soon(watch_engine(dut, trace))
    since = env.phy.cycle
    loads_before, ends_before = len(env.loads), len(env.ends)

    # TWO WRITES
    await FallingEdge(dut.clk)
    await env.drive_codes(0, strobe + 2, deskew)
    await env.drive_codes(0, strobe, deskew)
    await env.wait_cycles(MEASURE_WAIT)
    written = env.live(0)
    written_refs = int(dut.dt_kref_ok.value) & 3
    end, = await env.wait_end(1)
    await env.wait_cycles(4)
    watcher.cancel()

    # ONE MEASUREMENT OF THE SECOND CODES
    assert len(env.ends) == ends_before + 1, \
        f"{len(env.ends) - ends_before} reports after the writes, expected one"
    assert end.ok and end.cs == 0 and end.verified == 1 and end.retrained == 0, \
        f"the measurement ended with ok {end.ok}, CS {end.cs}, verified {end.verified}, retrained {end.retrained}"
    assert written["strobe"] == strobe and written["deskew"] == deskew and not written_refs, \
        f"tracker {written} and references taken {written_refs:#b} after the writes"
    reads = [b for b in env.pattern_bursts(since) if b["cs"] == 0]
    window = measured_window(env, reads, strobe, deskew, written["early"], written["late"])
    assert window.reason == TR_OK, f"the model's window step gives reason {window.reason} at the trained codes"
    check_load(env, loads_before, window)

    # WAIT BEFORE THE DECISION
    second = [index for index, (we, _, _) in enumerate(trace) if we][-1]
    taken = next(index for index, (_, hold, _) in enumerate(trace) if hold)
    first_read = next(index for index, (_, _, valid) in enumerate(trace) if valid and index > taken)
    dut._log.info(f"second write seen at trace cycle {second}, CS taken from {taken}, first window read asked "
                  f"for at {first_read}")
    assert first_read - taken >= MEASURE_WAIT + 1, \
        f"the first window read was asked for {first_read - taken} cycles after the job took the CS, " \
        f"before its wait of {MEASURE_WAIT} cycles and its decision state"
    env.check_phy()


@cocotb.test()
async def measurement_dropped_by_write(dut):
    """Codes written while the measurement of earlier written codes runs drop that measurement without a load or
    a report. The second write's own measurement then runs at its codes and gives the one load and report."""
    env, _ = await full_training(dut, 25, 40, eye_kwargs=WIDE_QUIET)
    trained = env.live(0)
    before, drift, ends = len(env.loads), env.drift(0), len(env.ends)

    # FIRST WRITE, MEASURED UNTIL A FEW READS HAVE GONE OUT
    since = env.phy.cycle
    await env.load_codes(0, trained["strobe"] + 2, trained["deskew"])
    for _ in range(20000):
        if len([b for b in env.pattern_bursts(since) if b["cs"] == 0]) >= 4:
            break
        await FallingEdge(dut.clk)
    first = [b for b in env.pattern_bursts(since) if b["cs"] == 0]
    assert len(first) >= 4, f"{len(first)} pattern reads in 20,000 cycles after the first write"
    assert len(env.ends) == ends and len(env.loads) == before, "the first measurement ended before the second write"

    # SECOND WRITE WHILE IT RUNS
    strobe = trained["strobe"] - 2
    await env.load_codes(0, strobe, trained["deskew"])
    written = env.live(0)
    for _ in range(20000):
        if len(env.ends) > ends:
            break
        await FallingEdge(dut.clk)
    await env.wait_cycles(2000)
    assert len(env.ends) == ends + 1, f"{len(env.ends) - ends} reports after two writes, one expected"
    end = env.ends[-1]
    assert end.cs == 0 and end.ok and end.verified == 1 and end.retrained == 0, \
        f"the measurement ended with ok {end.ok}, verified {end.verified}, retrained {end.retrained}"
    loads = [load for load in env.loads[before:] if not load["shift"]]
    assert len(loads) == 1, f"{len(loads)} loads after two writes, one expected"

    # THE LOAD IS THE SECOND MEASUREMENT'S
    reads = [b for b in env.pattern_bursts(since) if b["cs"] == 0]
    assert len(reads) >= WINDOW_READS + len(first), f"{len(reads)} pattern reads after two writes"
    window = measured_window(env, reads[-WINDOW_READS:], strobe, trained["deskew"], written["early"],
                             written["late"])
    assert window.reason == TR_OK, f"the model's window step gives reason {window.reason} at the written codes"
    check_load(env, before, window)
    assert env.drift(0) == drift + window.strobe - strobe, \
        f"R {drift} -> {env.drift(0)}, the measurement moved S from {strobe} to {window.strobe}"
    env.check_phy()


@cocotb.test()
async def wake_without_codes(dut):
    # nothing to verify on a CS that never had valid codes, and no training result either
    env = TrainEnv(dut, 66, tap_ps=40.0)
    await env.start()
    await env.request_verify(1)
    assert env.vf_done == [(1, 0, 0)], f"wake verify ended with {env.vf_done}"
    assert not env.ends and not env.phy.bursts


# MAINTENANCE SLOT AND SLEEP
@cocotb.test()
async def not_ready_while_asleep(dut):
    # a disabled CS answers NOT_READY at once, even while the power manager blocks it
    env = TrainEnv(dut, 67, tap_ps=40.0, cfg=[dict(en=0), {}])
    await env.start()
    dut.pm_hold.value = 1
    dut.pm_block.value = 3
    await env.pulse("rg_tr_start", 1)
    first, = await env.wait_end(1, limit=20)
    assert not first.ok and first.reason == NOT_READY and first.cs == 0
    assert not env.phy.bursts


async def wake_op(env, port, cs):
    """Raise a wake op of ``cs`` on the MNT (``mt``) or power manager (``pm_op``) port."""
    dut = env.dut
    await FallingEdge(dut.clk)
    getattr(dut, f"{port}_kind").value = OP_WAKE
    getattr(dut, f"{port}_cs").value = cs
    getattr(dut, f"{port}_tmpl").value = 0
    getattr(dut, f"{port}_valid").value = 1


async def granted(env, port, limit):
    """Cycles until the op on ``port`` is taken, or None; drops the request when taken."""
    dut = env.dut
    ready = dut.mt_ready if port == "mt" else dut.pm_op_ready
    for count in range(limit):
        await Timer(1, unit="ns")
        taken = int(ready.value)
        await FallingEdge(dut.clk)
        if taken:
            getattr(dut, f"{port}_valid").value = 0
            return count
    return None


@cocotb.test()
async def blocked_cs_not_granted(dut):
    env = TrainEnv(dut, 68, eye=["default", "default"], tap_ps=40.0)
    await env.start()
    await env.load_codes(0, 0, [16] * 8)

    # an MNT op of a blocked CS waits, an op of the power manager goes
    dut.pm_block.value = 2
    await wake_op(env, "mt", 1)
    assert await granted(env, "mt", 300) is None, "MNT op granted to a blocked CS"
    await wake_op(env, "pm_op", 1)
    assert await granted(env, "pm_op", 50) is not None, "power manager op not granted"
    await env.wait_cycles(200)
    assert [b["cs"] for b in env.phy.bursts] == [1], "the wake pulse did not reach CS 1"
    dut.pm_block.value = 0
    assert await granted(env, "mt", 300) is not None, "MNT op not granted after the block"

    # an op already offered while a burst runs is withdrawn when its CS gets blocked
    await FallingEdge(dut.clk)
    dut.enq_valid.value = 1
    dut.enq_write.value = 0
    dut.enq_cs.value = 0
    dut.enq_addr.value = 0x200
    dut.enq_len.value = 63
    await FallingEdge(dut.clk)
    dut.enq_valid.value = 0
    while int(dut.phy_cs_n.value) & 1:
        await FallingEdge(dut.clk)
    await wake_op(env, "mt", 1)
    await env.wait_cycles(3)
    assert not int(dut.phy_cs_n.value) & 1, "the burst ended before the block, so no offer waited"
    dut.pm_block.value = 2
    assert await granted(env, "mt", 400) is None, "an offered MNT op went to a blocked CS"
    dut.pm_block.value = 0
    assert await granted(env, "mt", 300) is not None
    await env.wait_cycles(200)
    env.check_phy()


# UNUSABLE CS AFTER A FAILED RETRAINING
@cocotb.test()
async def switch_retrain_fail_clears_valid(dut):
    env, _ = await full_training(dut, 71, 40, eye_kwargs=QUIET)
    loaded = set_record(100, [16] * 8, 90, 110, align=0x40)
    env.sets[1] = loaded
    env.phy.devices[0].no_rwds = True
    end, reads = await switch(env, 0, 0, 1)
    assert not end.ok and end.reason == TIMEOUT and end.retrained == 1
    live = env.live(0)
    assert live["valid"] == 0, "live VALID still set after verify and training failed"
    assert live["strobe"] == 100 and live["deskew"] == [16] * 8, "live codes changed"
    writes = [w for w in env.set_writes if w[1] == 1]
    assert writes and writes[-1][2] == loaded & ~(1 << 83), \
        "the loaded set did not get VALID 0 with its other fields kept"
    assert set_fields(env.sets[0])["valid"] == 1, "the set written back lost VALID"


@cocotb.test()
async def wake_retrain_fail_clears_valid(dut):
    env, _ = await full_training(dut, 72, 40, eye_kwargs=QUIET)
    codes = env.live(0)
    stored = list(env.sets)
    env.phy.devices[0].no_rwds = True
    end, fail, bad, reads = await wake_verify(env, 0)
    assert not end.ok and end.reason == TIMEOUT and end.retrained == 1
    assert fail == 1 and bad == 1, "the wake did not report the CS unusable"
    live = env.live(0)
    assert live["valid"] == 0, "live VALID still set after verify and training failed"
    assert live["strobe"] == codes["strobe"] and live["deskew"] == codes["deskew"]
    assert env.sets == stored, "a wake without a set load wrote a set"



@cocotb.test()
async def wake_retrain_window_fail_clears_valid(dut):
    """A wake verify fails on an eye moved 40 taps, and the retraining that follows passes steps 1 to 4 but
    fails its window step with DESKEW_RANGE, because the eye moves 8 taps late once the first window read of
    the retraining has returned. VALID is cleared as after any failed retraining."""
    kwargs = dict(edge_noise=0.0)
    env, _ = await full_training(dut, 20, 40, eye_kwargs=[kwargs, {}])
    eye = env.phy.devices[0].eye
    eye.step_taps += 40
    assert expected_outcome(eye, 0) == TR_OK, "the moved eye cannot be trained"
    outside, q_e, q_l = window_range_quiet(eye, 0, WINDOW_STEP_SHIFT)
    assert outside == list(range(8)) and q_e >= 0 and q_l + 7 <= 255, \
        f"only DQs {outside} outside their zones after the move, zones {q_e} and {q_l}"
    codes = env.live(0)
    since = env.phy.cycle

    async def move_at_window_step():
        while True:
            reads = env.pattern_bursts(since)
            longs = [index for index, b in enumerate(reads) if b["data_periods"] == LONG_PERIODS]
            if longs and any(b["data_periods"] == PROBE_PERIODS for b in reads[longs[0]:]):
                break
            await FallingEdge(dut.clk)
        eye.step_taps += WINDOW_STEP_SHIFT
    cocotb.start_soon(move_at_window_step())

    end, fail, bad, reads = await wake_verify(env, 0)
    assert not end.ok and end.reason == DESKEW_RANGE and end.retrained == 1, \
        f"ended with ok {end.ok}, reason {end.reason}, retrained {end.retrained}"
    assert fail == 1 and bad == 1, f"the wake reported fail {fail} and bad {bad}"
    long_reads = [b for b in reads if b["data_periods"] == LONG_PERIODS]
    first_long = reads.index(long_reads[0])
    window_reads = [b for b in reads[first_long:] if b["data_periods"] == PROBE_PERIODS]
    assert len(window_reads) == WINDOW_READS, f"{len(window_reads)} window reads in the retraining"
    live = env.live(0)
    assert live["valid"] == 0, "live VALID still set after verify and retraining failed"
    assert live["deskew"] == codes["deskew"], "a failed retraining changed the deskew codes"
    env.check_phy()


# TRACKER PROBE WITHOUT A READING
@cocotb.test()
async def probe_timeout_no_reading(dut):
    """A probe to a device that stops driving RWDS ends on the timeout and counts as failed."""
    env, _ = await full_training(dut, 74, 40, eye_kwargs=QUIET)
    dut.cfg_trk_period.value = 600
    dut.cfg_trk_en.value = 1
    for _ in range(4000):
        if (int(dut.dt_kref_ok.value) & 0b11) == 0b11:
            break
        await ClockCycles(dut.clk, 5)
    else:
        raise AssertionError("no reference on both sides 20,000 cycles after the training")
    fails = int(dut.dt_fails.value) & 0xFFFFFFFF
    env.phy.devices[0].no_rwds = True
    for _ in range(4000):
        if (int(dut.dt_fails.value) & 0xFFFFFFFF) != fails:
            break
        await ClockCycles(dut.clk, 5)
    else:
        raise AssertionError("no probe failed in 20,000 cycles with the device silent")
    assert (int(dut.dt_fails.value) & 0xFFFFFFFF) == fails + 1, "one timed-out probe counted more than once"
    dut.cfg_trk_en.value = 0
    env.phy.devices[0].no_rwds = False


# PENDING OFFSET BEFORE THE WRITE-BACK
@cocotb.test()
async def switch_applies_pending(dut):
    env = TrainEnv(dut, 73, tap_ps=40.0, eye_kwargs=QUIET)
    await env.start()
    cocotb.start_soon(env.predictor())
    dut.pd_en.value = 1
    dut.pd_last_code.value = SENSOR_CODE
    _, window = await train_and_measure(env, 0)
    await env.wait_cycles(40)
    assert env.ref_requests, "the load did not ask for the reference of ALIGN"
    # the reference answered 0, so a prediction of 5 taps leaves 5 taps pending
    await env.predict(0x300, 5)
    await env.wait_cycles(8)
    assert env.pending(0) == 5, f"pending {env.pending(0)}, expected 5"
    codes = env.live(0)
    drift = env.drift(0)

    # The edge estimates sit around C = S + Pend + F, so they hold the pending taps already and
    # stay where they are when the offset moves S. Tracking is off, so F is still F0.
    estimate = trained_estimate(window)
    edges = (code_of(estimate.early + 5 * 256), code_of(estimate.late + 5 * 256))
    assert (codes["early"], codes["late"]) == edges, \
        f"edges {codes['early']}..{codes['late']} with 5 taps pending, expected {edges}"
    estimate.apply(5 * 256)
    expect = dict(strobe=estimate.strobe, early=edges[0], late=edges[1], frac=estimate.frac,
                  width=estimate.width, kref_e=estimate.kref_e, kref_l=estimate.kref_l, ref_ok=1)
    end, _ = await switch(env, 0, 0, 1)
    back = [w for w in env.set_writes if w[1] == 0][-1]
    record = set_fields(back[2])
    for key in expect:
        assert record[key] == expect[key], \
            f"write-back {key} {record[key]}, expected {expect[key]} after the 5 pending taps"
    assert record["deskew"] == codes["deskew"] and record["valid"] == 1
    assert record["drift"] == drift & 0x1FF, "predicted moves counted into DRIFT"
    env.check_phy()


# SLOT PRIORITY AGAINST WAITING PROBES
async def enqueue_reads(dut, cs, count, length):
    """Queue ``count`` reads of ``length`` bytes on ``cs``, back to back from address 0x1000."""
    for index in range(count):
        await FallingEdge(dut.clk)
        dut.enq_valid.value = 1
        dut.enq_write.value = 0
        dut.enq_cs.value = cs
        dut.enq_addr.value = 0x1000 + length * index
        dut.enq_len.value = length - 1
        while True:
            await Timer(1, unit="ns")
            ready = int(dut.enq_ready.value)
            await FallingEdge(dut.clk)
            if ready:
                break
        dut.enq_valid.value = 0


PROBE_PERIOD = 150
PROBE_STARVE = 16
# B of a probe at clk/2, fixed latency 6 and the bench's CS# limit: (2*6 + 10)*2 + 1 + 36 - 2
PROBE_BOUND = 79
ALLOWANCE_FILL = PROBE_BOUND * 4096 // 77  # cycles the reset share takes to pay for one probe


def start_tracking(dut):
    # A short starve limit lets a due probe ask for the slot while it is busy
    dut.cfg_trk_period.value = PROBE_PERIOD | (PROBE_PERIOD << 16)
    dut.cfg_trk_starve.value = PROBE_STARVE | (PROBE_STARVE << 16)
    dut.cfg_trk_min_eye.value = 4 | (4 << 8)
    dut.cfg_trk_en.value = 3


@cocotb.test()
async def probe_waiting_held_by_training(dut):
    """A probe picked while the allowance is short still waits once the allowance is there, because
    a training runs."""
    env, _ = await full_training(dut, 53, 40)
    start_tracking(dut)
    await env.wait_cycles(400)
    assert [b for b in env.phy.bursts if b["cmd"] == pm.CMD_PAT_RD and b["data_periods"] == PROBE_PERIODS], \
        "the tracker sent no probe"

    # Probes are due every PROBE_PERIOD cycles, far more often than the allowance pays for, so
    # one is always picked and waiting for it. Reads of the trained CS keep the queue busy.
    count, length = 8, 256
    cocotb.start_soon(enqueue_reads(dut, 0, count, length))
    await env.wait_cycles(PROBE_PERIOD)
    level = int(dut.ma_allow_level.value)
    assert level < PROBE_BOUND, f"allowance at {level} cycles, so no probe waits for it"
    since = env.phy.cycle
    dut.rg_tr_start.value = 1
    await FallingEdge(dut.clk)
    dut.rg_tr_start.value = 0
    end, = await env.wait_end(1)
    assert end.ok and end.cs == 0, f"training failed, reason {end.reason}"
    await env.wait_cycles(2000)

    reads = env.pattern_bursts(since)
    training, probes = split_training(reads)
    assert training, "the training sent no pattern read"
    last = training[-1]
    assert last["end"] - training[0]["start"] > ALLOWANCE_FILL, \
        "the training ended before the allowance could pay for the waiting probe"
    inside = [b for b in probes if training[0]["start"] < b["start"] < last["end"]]
    assert not inside, f"{len(inside)} probes ran inside the training"
    assert [b for b in probes if b["start"] > last["end"]], "probes did not resume after the training"

    # the held reads return the device's data in queue order
    device = env.phy.devices[0]
    words = count * length // 8
    for _ in range(20000):
        if len(env.rb_words) >= words:
            break
        await FallingEdge(dut.clk)
    expect = [int.from_bytes(device.read_bytes(0x1000 + 8 * k, 8), "little") for k in range(words)]
    assert len(env.rb_words) == words, f"{len(env.rb_words)} of {words} words returned"
    assert env.rb_words == expect, "reads held behind the training returned wrong data"
    dut.cfg_trk_en.value = 0
    env.check_phy()


@cocotb.test()
async def pm_op_ahead_of_probe(dut):
    env, _ = await full_training(dut, 51, 40)
    arb = dut.u_mnt_arb
    start_tracking(dut)
    await env.wait_cycles(400)

    # a long MNT wake pulse of CS 1 holds the slot over the next probe of CS 0
    dut.cfg_wake_pulse.value = 80 | (600 << 16)
    await wake_op(env, "mt", 1)
    assert await granted(env, "mt", 300) is not None, "MNT op not granted"
    for _ in range(600):
        await FallingEdge(dut.clk)
        if int(arb.dt_op_valid.value):
            break
    else:
        raise AssertionError("no probe came due during the MNT op")
    assert int(arb.ma_busy.value), "the MNT op ended before the probe came due"

    # the power manager asks too, and takes the slot first
    dut.pm_block.value = 2
    await wake_op(env, "pm_op", 1)
    waiting = None
    for _ in range(2000):
        await Timer(1, unit="ns")
        taken = int(dut.pm_op_ready.value)
        probe = int(arb.dt_op_valid.value)
        await FallingEdge(dut.clk)
        if taken:
            dut.pm_op_valid.value = 0
            waiting = probe
            break
    assert waiting is not None, "power manager op not granted"
    assert waiting, "the probe was no longer waiting when the power manager op was granted"
    await env.wait_cycles(1600)
    dut.pm_block.value = 0
    await env.wait_cycles(400)

    # PHY order: MNT pulse, power manager pulse, then the probe
    pulses = [b for b in env.phy.bursts if b["cs"] == 1]
    assert len(pulses) == 2, f"{len(pulses)} wake pulses on CS 1"
    probes = [b for b in env.phy.bursts if b["cmd"] == pm.CMD_PAT_RD and b["data_periods"] == PROBE_PERIODS
              and b["start"] > pulses[0]["end"]]
    assert probes, "the waiting probe never ran"
    assert probes[0]["start"] > pulses[1]["end"], "the probe ran ahead of the power manager op"
    dut.cfg_trk_en.value = 0
    env.check_phy()


# REFERENCE REQUEST OUT AT A SWITCH
FIRST_CODE = 0x2C4
SECOND_CODE = 0x2E1
# A held request is taken this many cycles after the switch request, well inside the 64 cycles
# a wake waits for its offset
REF_HOLD = 36


async def accept_reference(env, after):
    """Let the predictor take the tracker's waiting reference request ``after`` cycles from now."""
    dut = env.dut
    await env.wait_cycles(after)
    assert int(dut.dt_pd_req.value), "no reference request waiting, so nothing deferred the offset"
    count = len(env.ref_requests)
    # Raise the ready between a rising and a falling edge, so that the predictor view sees the
    # request and the ready together before the grant edge.
    await cocotb.triggers.RisingEdge(dut.clk)
    await Timer(1, unit="ns")
    dut.pd_req_ready.value = 1
    while len(env.ref_requests) == count:
        await FallingEdge(dut.clk)
    await FallingEdge(dut.clk)


def moved(codes, move):
    return {key: codes[key] + move for key in ("strobe", "early", "late")}


def check_written_back(env, index, since, live, move, align, drift):
    """The set of the old ratio holds the live codes moved by the whole applied offset."""
    writes = [w for w in env.set_writes[since:] if w[1] == index]
    assert writes, f"set {index} not written back"
    record = set_fields(writes[-1][2])
    expect = moved(live, move)
    for key in expect:
        assert record[key] == expect[key], \
            f"write-back {key} {record[key]}, live {live[key]} plus {move} applied taps expected"
    assert record["deskew"] == live["deskew"] and record["valid"] == 1
    assert record["align"] == align and record["drift"] == drift & 0x1FF, \
        f"write-back ALIGN {record['align']:#x} DRIFT {record['drift']}"


def check_set_verified(env, end, reads, stored, drift, move, loads_before):
    """The set was loaded at STROBE + (R - DRIFT), moved by ``move`` and verified there."""
    estimate = set_estimate(stored, drift)
    estimate.apply(256 * move)
    expect = check_verify(env, end, reads, estimate, stored["deskew"], loads_before, drift)
    assert expect.passed, "the loaded set did not verify"


@cocotb.test()
async def switch_waits_for_reference(dut):
    """Switches that start while the reference request of the last training still waits."""
    first_move, second_move = 4, 6
    env = TrainEnv(dut, 77, tap_ps=40.0, eye_kwargs=QUIET)
    eye = env.phy.devices[0].eye
    await env.start()
    cocotb.start_soon(env.predictor())
    dut.pd_en.value = 1
    dut.pd_last_code.value = SENSOR_CODE
    dut.pd_req_ready.value = 0
    end, _, _ = await env.train(0)
    assert end.ok
    at_half = env.live(0)

    # The predictor holds the reference of the training, so the whole offset of the switch is
    # known only after the switch has started, and the write-back has to wait for it.
    eye.step_taps += first_move
    await env.predict(FIRST_CODE, first_move)
    dut.pd_last_code.value = FIRST_CODE
    drift = env.drift(0)
    since = len(env.set_writes)
    switching = cocotb.start_soon(switch(env, 0, 0, 1))
    await accept_reference(env, REF_HOLD)
    assert not [w for w in env.set_writes[since:] if w[1] == 0], \
        "set 0 written back before the reference of its offset was taken"
    # the reference of the clk/4 training waits in its turn
    dut.pd_req_ready.value = 0
    end, _ = await switching
    assert end.ok, f"training at clk/4 failed, reason {end.reason}"
    check_written_back(env, 0, since, at_half, first_move, FIRST_CODE, drift)
    at_quarter = env.live(0)

    # switch back while the reference of the clk/4 training waits
    eye.step_taps += second_move
    await env.predict(SECOND_CODE, first_move + second_move)
    dut.pd_last_code.value = SECOND_CODE
    env.ref_answer = first_move * 256
    drift = env.drift(0)
    stored = set_fields(env.sets[0])
    since = len(env.set_writes)
    loads = len(env.loads)
    switching = cocotb.start_soon(switch(env, 0, 1, 0))
    await accept_reference(env, REF_HOLD)
    assert not [w for w in env.set_writes[since:] if w[1] == 1], \
        "set 1 written back before the reference of its offset was taken"
    end, reads = await switching
    check_written_back(env, 1, since, at_quarter, second_move, SECOND_CODE, drift)
    check_set_verified(env, end, reads, stored, drift, second_move, loads)

    # the set written back after the late offset holds at clk/4
    env.ref_answer = (first_move + second_move) * 256
    drift = env.drift(0)
    stored = set_fields(env.sets[1])
    loads = len(env.loads)
    end, reads = await switch(env, 0, 0, 1)
    check_set_verified(env, end, reads, stored, drift, 0, loads)
    codes = [request[2] for request in env.ref_requests]
    assert codes == [SENSOR_CODE, FIRST_CODE, FIRST_CODE, SECOND_CODE], \
        f"reference requests for codes {[hex(code) for code in codes]}"
    env.check_phy()


# REQUESTS THAT MEET

async def start_pulse(env, mask):
    await env.pulse("rg_tr_start", mask)


async def write_on_load(env, cs, strobe, deskew, valid, shift=0):
    """Drive a firmware write of CS ``cs``'s live codes in the cycle of the engine's next load of
    that CS, and return the load."""
    dut = env.dut
    while True:
        await FallingEdge(dut.clk)
        if (int(dut.tr_ld_valid.value) and int(dut.tr_ld_cs.value) == cs
                and int(dut.tr_ld_shift.value) == shift):
            break
    load = dict(strobe=int(dut.tr_ld_strobe.value), deskew=unpack(int(dut.tr_ld_deskew.value), 5, 8))
    await env.drive_codes(cs, strobe, deskew, valid)
    return load


@cocotb.test()
async def train_start_while_queued_or_running(dut):
    """A start for a CS whose training is queued joins it, and one for a CS whose training runs
    queues one more. CS 0 therefore trains twice and CS 1 once, in CS order."""
    env = TrainEnv(dut, 81, tap_ps=40.0)
    await env.start()
    await start_pulse(env, 0b01)
    await env.wait_cycles(300)
    await start_pulse(env, 0b10)
    await env.wait_cycles(100)
    await start_pulse(env, 0b10)
    await start_pulse(env, 0b01)
    ends = await env.wait_end(3)
    assert [end.cs for end in ends] == [0, 0, 1], f"trainings ended for CS {[end.cs for end in ends]}"
    assert all(end.ok for end in ends), f"reasons {[end.reason for end in ends]}"
    await env.wait_cycles(3000)
    assert len(env.ends) == 3, f"a further training ran for CS {env.ends[3].cs}"
    assert int(dut.tr_busy.value) == 0
    env.check_phy()


@cocotb.test()
async def code_write_meets_training_load(dut):
    """A firmware write of the live codes in the cycle a training loads them is lost: the trained
    codes stay, tracked and VALID, and no measurement or report follows."""
    env = TrainEnv(dut, 82, tap_ps=40.0)
    await env.start()
    # a first training gives the CS an eye width, so a write of VALID codes would queue a measurement
    end, _, _ = await env.train(0)
    assert end.ok, f"first training failed, reason {end.reason}"
    before = len(env.ends)
    writer = cocotb.start_soon(write_on_load(env, 0, 3, [9] * 8, 1))
    end, _, since = await env.train(0)
    assert end.ok, f"training failed, reason {end.reason}"
    load = await writer
    await env.wait_cycles(3000)
    live = env.live(0)
    assert live["strobe"] == load["strobe"] and live["deskew"] == load["deskew"], \
        f"live codes {live}, the training loaded {load}"
    assert live["valid"] == 1 and int(dut.dt_tracked.value) & 1, "trained codes not VALID and tracked"
    assert len(env.ends) == before + 1, f"{len(env.ends) - before - 1} further reports after the training"
    after = [b for b in env.pattern_bursts(since) if b["start"] > env.phy.cycle - 3000]
    assert not after, f"{len(after)} pattern reads after the training"
    assert int(dut.tr_busy.value) == 0
    env.check_phy()


@cocotb.test()
async def code_write_meets_set_load(dut):
    """A firmware write of the live codes, with VALID 0, in the cycle a ratio switch loads a set
    without references is lost: the switch still measures the set's codes and reports a passed
    measurement, and the CS ends VALID and tracked with both references."""
    env, _ = await full_training(dut, 83, 40, eye_kwargs=WIDE_QUIET)
    await switch(env, 0, 0, 1)
    stored = set_fields(env.sets[0])
    env.sets[0] = set_record(stored["strobe"], stored["deskew"], stored["early"], stored["late"],
                             align=stored["align"], drift=signed(stored["drift"], 9),
                             frac=stored["frac"], width=stored["width"])
    env.cfg[0].ck_div = 0
    env.apply_cfg()
    before = len(env.ends)
    writer = cocotb.start_soon(write_on_load(env, 0, 3, [9] * 8, 0))
    await FallingEdge(dut.clk)
    dut.cm_sw_cs.value = 0
    dut.cm_sw_old_ratio.value = 1
    dut.cm_sw_new_ratio.value = 0
    dut.cm_sw_req.value = 1
    done = env.sw_done
    while env.sw_done == done:
        await FallingEdge(dut.clk)
    dut.cm_sw_req.value = 0
    load = await writer
    await env.wait_cycles(3000)
    live = env.live(0)
    assert live["valid"] == 1 and live["deskew"] == load["deskew"], \
        f"live codes {live}, the set load gave {load}"
    ends = env.ends[before:]
    assert len(ends) == 1 and ends[0].ok and ends[0].verified == 1, \
        f"switch reports {[(e.ok, e.verified, e.reason) for e in ends]}, expected one passed measurement"
    assert int(dut.dt_kref_ok.value) & 0b11 == 0b11, "the CS has no references after the switch"
    env.check_phy()


@cocotb.test()
async def train_start_meets_sleep(dut):
    """A start in the cycle a sleep cycle closes the channel waits until the wake has ended."""
    env = TrainEnv(dut, 84, tap_ps=40.0)
    await env.start()
    await FallingEdge(dut.clk)
    dut.pm_close.value = 1
    dut.rg_tr_start.value = 1
    await FallingEdge(dut.clk)
    dut.rg_tr_start.value = 0
    await env.wait_cycles(800)
    assert not env.ends and not env.phy.bursts, "training ran inside the sleep cycle"
    dut.pm_close.value = 0
    first, = await env.wait_end(1)
    assert first.ok and first.cs == 0, f"training of CS 0 failed, reason {first.reason}"
    env.check_phy()
