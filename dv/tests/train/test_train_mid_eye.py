import random

import cocotb
from cocotbext.axi import AxiResp

from env import regmap as rm
from env.els_env import test_seed
from model import psram_phy as pm
from model.psram_phy import ModelError
from train_bench import EDGE_TOLERANCE, MB, TAPS_CK_TOLERANCE, TRAIN_BUDGET, VERIFY_READ_BYTES, TrainBench

TARGET = "test-train_mid_eye"
# Eye centres in strobe codes by tap size in ps
CENTRES = {28.0: range(100, 150, 5), 30.0: range(120, 145, 5)}
SKEW_SPREAD = 4
# At 28.7 ps this skew gives a common window of 36.5 taps, which two moves of 20 taps carry to 109.6..146.1
MOVED_TAP_PS = 28.7
MOVED_SKEW = [-10, 11, 3, -4, 6, 0, -7, 8]
MOVED_WINDOW = (109.6, 146.1)
EYE_MOVE = 20
MOVES = 2


def mid_eye(tap_ps, skew=None):
    rng = random.Random(f"mid-eye:{test_seed()}")
    if skew is None:
        skew = [rng.randint(-SKEW_SPREAD, SKEW_SPREAD) for _ in range(8)]
    eyes = ["strict"] * rm.NUM_CS
    eyes[0] = pm.Eye.strict(rng, tap_ps=tap_ps, skew=skew)
    return eyes


def training_span(reads):
    """Cycles from the first 16-byte pattern read of a training to the return of its last read."""
    full = [index for index, burst in enumerate(reads) if burst["bytes_read"] > VERIFY_READ_BYTES]
    if not full:
        return None
    last = reads[-1]
    return max(last["end"], last["last_return"] or 0) - reads[full[0]]["start"]


async def trained_problems(bench, cs, status, valid, cycles, window):
    """What a passed training at clk/2 must show, against the model: DONE and VALID, TR_CK and TR_EYE on
    the model's eye, the stored set VALID, a read that returns its data, centred codes and the time budget."""
    env = bench.env
    reason = rm.REASON_NAMES[status["reason"]]
    if not status["done"] or status["fail"] or not valid:
        return [f"TR_STATUS {status} ({reason}), VALID {valid}"]
    problems = []
    taps_ck = (await env.read_reg("CS_TR_CK", cs)) & rm.TR_CK_MASK
    model_ck = 2 * bench.eye(cs).beat_taps(0)
    if abs(taps_ck - model_ck) > TAPS_CK_TOLERANCE:
        problems.append(f"TR_CK {taps_ck}, the model's CK is {model_ck:.1f} taps")
    seen = rm.tr_eye_fields(await env.read_reg("CS_TR_EYE", cs))
    if abs(seen["early"] - window[0]) > EDGE_TOLERANCE or abs(seen["late"] - window[1]) > EDGE_TOLERANCE:
        problems.append(f"TR_EYE {seen['early']}..{seen['late']}, the model's window is {window[0]}..{window[1]}")
    stored = await bench.read_set(cs, 0)
    if not stored["valid"]:
        problems.append("the clk/2 set is not VALID")
    if cycles is not None and cycles > TRAIN_BUDGET:
        problems.append(f"training took {cycles} cycles, budget {TRAIN_BUDGET}")
    address = bench.bases[cs] + 0x7F00 + bench.rng.randrange(64)
    result = await env.sys.read(address, 32, arid=cs)
    if result.resp != AxiResp.OKAY:
        problems.append(f"read at {address:#x} answered {result.resp}")
    elif result.data != bench.mirror.expect(address, 32):
        problems.append(f"read at {address:#x} returned wrong data")
    else:
        try:
            env.phy[cs >> 1].check_centred(cs)
        except ModelError as error:
            problems.append(str(error))
    return problems


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def train_mid_range(dut):
    """Strict eyes at 28 ps centred at codes 100 to 145, and at 30 ps at codes 120 to 140, all train at clk/2
    within the budget."""
    bench = await TrainBench.create(dut, {0: dict(base=0 * MB)}, tap_ps=28.0, eye=mid_eye(28.0), watchdog=800_000)
    env = bench.env
    eye = bench.eye(0)
    failures = []
    cases = [(tap, centre) for tap, centres in CENTRES.items() for centre in centres]
    for tap, centre in cases:
        await env.wait_idle()
        env.phy[0].set_tap(tap)
        eye.place_centre(centre, 0, bench.cycle)
        window = bench.model_window(0, 0)
        outcome = (await bench.train(0b0001))[0]
        problems = await trained_problems(bench, 0, outcome.status, outcome.valid, outcome.cycles, window)
        dut._log.info("%s: tap %.0f ps, eye centre %d, window %d..%d, skew %s: %d cycles, %d pattern reads, "
                      "TR_STATUS %s, %s", TARGET, tap, centre, window[0], window[1], eye.skew, outcome.cycles, len(outcome.pattern_reads),
                      outcome.status, "; ".join(problems) or "trained")
        if problems:
            failures.append(f"{tap:.0f} ps, centre {centre} (window {window[0]}..{window[1]}): {problems[0]}")
    await bench.finish()
    assert not failures, f"{len(failures)} of {len(cases)} trainings failed, first: {failures[0]}"


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def train_moved_retrain(dut):
    """At 28.7 ps an eye that has moved twice by 20 taps to 109.6..146.1 fails the verify of an enable,
    and the training that follows must pass."""
    bench = await TrainBench.create(dut, {0: dict(base=0 * MB)}, tap_ps=MOVED_TAP_PS,
                                    eye=mid_eye(MOVED_TAP_PS, MOVED_SKEW), watchdog=800_000)
    env = bench.env
    eye = bench.eye(0)
    eye.place_centre(sum(MOVED_WINDOW) / 2 - MOVES * EYE_MOVE, 0, bench.cycle)
    window = bench.model_window(0, 0)
    outcome = (await bench.train(0b0001))[0]
    problems = await trained_problems(bench, 0, outcome.status, outcome.valid, outcome.cycles, window)
    assert not problems, f"CS0: first training on the window {window[0]}..{window[1]}: {problems[0]}"
    await bench.traffic([0], operations=6, xip=False)

    # TWO MOVES, EACH FOLLOWED BY AN ENABLE
    statuses = []
    for move in range(MOVES):
        eye.step_taps += EYE_MOVE
        window = bench.model_window(0, 0)
        await env.write_reg("ERR", (1 << rm.ERR_ALL_W) - 1)
        mark = len(env.phy[0].bursts)
        await bench.enable_again(0, limit=150_000)
        status = rm.tr_status_fields(await env.read_reg("CS_TR_STATUS", 0))
        strobe, valid, _ = await bench.live_codes(0)
        reads = env.phy[0].pattern_reads(0, mark)
        span = training_span(reads)
        err = await env.read_reg("ERR")
        statuses.append(status)
        low, high = bench.model_final_window(0, 0, [pm.DESKEW_HOME] * 8)
        dut._log.info("%s: move %d, model window %.1f..%.1f, enable gave TR_STATUS %s, ERR %#x, strobe %d VALID %d, "
                      "%d pattern reads, training span %s cycles", TARGET, move + 1, low, high, status, err, strobe,
                      valid, len(reads), span)
        if status["retrained"] or status["fail"]:
            problems = await trained_problems(bench, 0, status, valid, span, window)
            assert not problems, \
                f"CS0: retraining after move {move + 1} on the window {window[0]}..{window[1]}: {problems[0]}"
        else:
            assert status["verified"] and valid, f"CS0: TR_STATUS {status}, VALID {valid} after the enable"
    low, high = bench.model_final_window(0, 0, [pm.DESKEW_HOME] * 8)
    assert abs(low - MOVED_WINDOW[0]) < 0.1 and abs(high - MOVED_WINDOW[1]) < 0.1, \
        f"the moved eye's window is {low:.1f}..{high:.1f}, the case needs {MOVED_WINDOW[0]}..{MOVED_WINDOW[1]}"
    assert statuses[-1]["retrained"], \
        f"CS0: the last enable verified ({statuses[-1]}), so no retraining on the moved eye was exercised"
    await bench.traffic([0], operations=10, xip=False)
    await bench.finish()
