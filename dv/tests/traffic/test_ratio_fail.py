import itertools
import random

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge
from cocotbext.axi import AxiResp

from env import regmap as rm
from env.els_env import _responses_paused, test_seed
from model import psram_phy as pm
from train.train_bench import MB, TrainBench

TARGET = "test-traffic_ratio_fail"
BASES = {0: 0 * MB, 2: 2 * MB}
EYE_FRAC = 0.42
# No window of 3 taps survives the coarse sweep at clk/4, so the training there fails with NO_WINDOW
CLK4_FRAC = 0.02
SKEW = [-3, 2, 0, 4, -4, 1, -1, 3]
ROUNDS = 3
COMMIT_DELAY = (0, 40)  # cycles from the AR or AW handshake to the COMMIT write
OPEN_DELAY = (200, 3000)  # cycles from the COMMIT write to the release of the held channel
XIP_BEATS = 256
SYS_BEATS = 64
OKAY, SLVERR = int(AxiResp.OKAY), int(AxiResp.SLVERR)


def known(signal):
    """Value of a signal, or None while any bit is X or Z."""
    try:
        return int(signal.value)
    except ValueError:
        return None


class PortWatch:
    """Handshakes of one AXI port, sampled at every rising edge: the cycles of its address handshakes and,
    given a read data channel, every R beat as (cycle, id, data, resp, last)."""

    def __init__(self, dut, address, data=None):
        self.dut = dut
        self.address = address
        self.data = data
        self.accepted = []
        self.beats = []
        cocotb.start_soon(self._run())

    def signal(self, name):
        return getattr(self.dut, name)

    async def _run(self):
        valid, ready = self.signal(f"{self.address}valid"), self.signal(f"{self.address}ready")
        if self.data is not None:
            rvalid, rready = self.signal(f"{self.data}valid"), self.signal(f"{self.data}ready")
            rid, rdata = self.signal(f"{self.data}id"), self.signal(f"{self.data}data")
            rresp, rlast = self.signal(f"{self.data}resp"), self.signal(f"{self.data}last")
        cycle = 0
        while True:
            await RisingEdge(self.dut.clk)
            cycle += 1
            if int(valid.value) and int(ready.value):
                self.accepted.append(cycle)
            if self.data is not None and int(rvalid.value) and int(rready.value):
                beat = (cycle, known(rid), known(rdata), known(rresp), known(rlast))
                if None in beat:
                    self.dut._log.error("%s beat %d at cycle %d carries X or Z: id %s, data %s, resp %s, last %s",
                                        self.data, len(self.beats), cycle, rid.value, rdata.value, rresp.value,
                                        rlast.value)
                self.beats.append(beat)

    async def next_accept(self, limit=5000):
        count = len(self.accepted)
        for _ in range(limit):
            await RisingEdge(self.dut.clk)
            if len(self.accepted) > count:
                return
        raise AssertionError(f"no {self.address} handshake within {limit} cycles")


def beat_problems(bench, beats, address, label):
    """Every beat of an INCR read of 8-byte beats from ``address`` is OKAY with its data, or SLVERR."""
    problems = []
    for index, (_, _, data, resp, _) in enumerate(beats):
        if resp == SLVERR:
            continue
        if resp != OKAY:
            problems.append(f"{label} beat {index}: resp {resp}")
            continue
        if data is None:
            problems.append(f"{label} beat {index}: OKAY with X or Z on the data")
            continue
        expected = bench.mirror.expect(address + 8 * index, 8)
        seen = data.to_bytes(8, "little")
        if seen != expected:
            wrong = next(lane for lane in range(8) if seen[lane] != expected[lane])
            problems.append(f"{label} beat {index}: OKAY with {seen[wrong]:#04x} for the byte "
                            f"{expected[wrong]:#04x} at {address + 8 * index + wrong:#x}")
    return problems


def clk4_bursts(env, cs, mark):
    """Traffic bursts of ``cs`` at clk/4 since burst index ``mark``; its clk/4 codes are never VALID here."""
    return [burst for burst in env.phy[cs >> 1].bursts[mark:]
            if burst["cs"] == cs and burst["kind"] in ("read", "write") and burst["ck_div"] == 1]


def clk4_problems(env, cs, mark, label):
    late = clk4_bursts(env, cs, mark)
    if not late:
        return []
    training = [burst for burst in env.phy[cs >> 1].pattern_reads(cs, mark) if burst["ck_div"] == 1]
    span = f"cycles {training[0]['start']} to {training[-1]['end']}" if training else "no cycles"
    first = late[0]
    return [f"{label}: {len(late)} CS{cs} traffic bursts at clk/4 without VALID clk/4 codes, the first a "
            f"{first['kind']} at cycle {first['start']} with strobe {first['codes'][0]}, after the clk/4 training "
            f"at {span}"]


def hold(channel):
    channel.set_pause_generator(itertools.repeat(True))


def release(channel):
    channel.set_pause_generator(None)
    channel.pause = False


async def start_partial_write(env, address, data, sent, awid):
    """AW and the first ``sent`` W beats of an INCR write of 8-byte beats. Returns a coroutine that sends the
    other beats and returns the B response."""
    master = env.sys.write_if
    await master.wait()
    words = [int.from_bytes(data[8 * index:8 * index + 8], "little") for index in range(len(data) // 8)]
    paused = _responses_paused(master, "_process_write_resp_cr", master._process_write_resp)
    paused.__enter__()
    aw = master.aw_channel._transaction_obj()
    aw.awid, aw.awaddr, aw.awlen, aw.awsize, aw.awburst = awid, address, len(words) - 1, 3, 1
    await master.aw_channel.send(aw)

    async def send(first, last):
        for index in range(first, last):
            w = master.w_channel._transaction_obj()
            w.wdata, w.wstrb, w.wlast = words[index], 0xFF, int(index == len(words) - 1)
            await master.w_channel.send(w)
        await master.w_channel.wait()

    await send(0, sent)

    async def finish():
        await send(sent, len(words))
        b = await master.b_channel.recv()
        paused.__exit__(None, None, None)
        return AxiResp(int(b.bresp))

    return finish()


async def write_problems(bench, address, data, resp, label):
    """A write answered OKAY has its bytes on the device, and one answered otherwise must be SLVERR."""
    env = bench.env
    if resp == AxiResp.OKAY:
        bench.mirror.write(address, data)
        await env.wait_idle()
        offset = env.cs_cfg[0].offset(address)
        if env.device(0).read_bytes(offset, len(data)) != data:
            return [f"{label}: write at {address:#x} answered OKAY, the device holds other bytes at {offset:#x}"]
    elif resp != AxiResp.SLVERR:
        return [f"{label}: write at {address:#x} answered {resp}"]
    return []


async def bench_with_failing_clk4(dut):
    rng = random.Random(f"ratio-eye:{test_seed()}")
    eyes = ["strict"] * rm.NUM_CS
    eyes[0] = pm.Eye.strict(rng, tap_ps=40.0, eye_frac=EYE_FRAC, skew=SKEW)
    bench, _ = await TrainBench.trained(dut, {cs: dict(base=base) for cs, base in BASES.items()}, tap_ps=40.0,
                                        eye=eyes, watchdog=2_000_000)
    bench.eye(0).ratio_eye_frac[1] = CLK4_FRAC
    for offset in range(0, 0x2000, 0x200):
        data = bytes(bench.rng.randrange(256) for _ in range(0x200))
        await bench.env.sys.write(BASES[0] + offset, data, awid=1)
        bench.mirror.write(BASES[0] + offset, data)
    await bench.env.wait_idle()
    return bench


async def start_switch(bench, cs):
    """Write the clk/4 ratio into the shadow CS_CFG and return a coroutine that commits it."""
    env = bench.env
    cfg = env.cs_cfg[cs]
    cfg.ck_div = 1
    await env.write_reg("ERR", (1 << rm.ERR_ALL_W) - 1)
    await env.write_reg("CS_CFG", cfg.cfg_word(), cs)
    return env.commit(1 << cs, limit=200_000)


async def expect_failed_switch(bench, cs):
    """The training at clk/4 failed and left the CS without VALID codes; then the CS goes back to clk/2."""
    env = bench.env
    status = rm.tr_status_fields(await env.read_reg("CS_TR_STATUS", cs))
    _, valid, _ = await bench.live_codes(cs)
    assert status["fail"] and status["reason"] == rm.REASON_NO_WINDOW and not valid, \
        f"CS{cs}: TR_STATUS {status}, VALID {valid} after the switch to clk/4, the case needs a NO_WINDOW failure"
    back = await bench.switch(cs, 0)
    assert back.status["done"] and not back.status["fail"], f"CS{cs}: TR_STATUS {back.status} back at clk/2"
    return status


async def commit_between(bench, commit, commit_delay, open_delay):
    """Start ``commit`` after ``commit_delay`` cycles and return ``open_delay`` cycles later with its task and the
    cycle of its COMMIT write."""
    clk = bench.env.dut.clk
    await ClockCycles(clk, commit_delay)
    committing = cocotb.start_soon(commit)
    commit_at = bench.cycle
    await ClockCycles(clk, open_delay)
    return committing, commit_at


async def failed_switch_rounds(bench, run_round):
    """ROUNDS switches of CS0 to clk/4 whose training fails. ``run_round(round_index, mark)`` drives the traffic
    of one round around its switch and returns its problems and the cycle of its COMMIT write; every clk/4
    traffic burst since ``mark`` is a problem too."""
    env = bench.env
    failures, misruns = [], []
    for round_index in range(ROUNDS):
        mark = len(env.phy[0].bursts)
        problems, commit_at = await run_round(round_index, mark)
        misruns += clk4_problems(env, 0, mark, f"round {round_index} (COMMIT written at cycle {commit_at})")
        failures += problems
        await expect_failed_switch(bench, 0)
    await bench.finish()
    failures = misruns + failures
    assert not failures, f"{len(failures)} problems, first: {failures[0]}"


@cocotb.test(timeout_time=80, timeout_unit="ms")
async def xip_read_across_failed_switch(dut):
    """An XIP read of CS0 held by xip_rready across a switch to clk/4 whose training fails: every beat is
    OKAY with its data or SLVERR, and no traffic burst of CS0 runs at clk/4."""
    bench = await bench_with_failing_clk4(dut)
    env = bench.env
    rng = random.Random(f"ratio-fail-xip:{test_seed()}")
    watch = PortWatch(dut, "xip_ar", "xip_r")

    async def run_round(round_index, mark):
        address = BASES[0] + 0x800 * (round_index % 2)
        commit_delay, open_delay = rng.randint(*COMMIT_DELAY), rng.randint(*OPEN_DELAY)
        first = len(watch.beats)
        commit = await start_switch(bench, 0)
        hold(env.xip.r_channel)
        event = env.xip.init_read(address, 8 * XIP_BEATS, arid=round_index)
        await watch.next_accept()
        committing, commit_at = await commit_between(bench, commit, commit_delay, open_delay)
        release(env.xip.r_channel)
        await event.wait()
        await committing

        beats = watch.beats[first:]
        slverr = sum(1 for beat in beats if beat[3] == SLVERR)
        unknown = sum(1 for beat in beats if beat[2] is None)
        problems = beat_problems(bench, beats, address, f"round {round_index} XIP read at {address:#x}")
        if len(beats) != XIP_BEATS:
            problems.append(f"round {round_index}: {len(beats)} R beats, {XIP_BEATS} expected")
        dut._log.info("%s: round %d, COMMIT %d cycles after AR, xip_rready open %d cycles later: %d SLVERR beats "
                      "(%d with X data), %d clk/4 traffic bursts, %d problems", TARGET, round_index, commit_delay,
                      open_delay, slverr, unknown, len(clk4_bursts(env, 0, mark)), len(problems))
        return problems, commit_at

    await failed_switch_rounds(bench, run_round)


@cocotb.test(timeout_time=80, timeout_unit="ms")
async def sys_read_behind_id_across_failed_switch(dut):
    """A system read of CS0 held behind a read of its ID on the other channel, whose R is held, across a
    switch of CS0 to clk/4 whose training fails: OKAY with its data or SLVERR, and no clk/4 traffic burst."""
    bench = await bench_with_failing_clk4(dut)
    env = bench.env
    rng = random.Random(f"ratio-fail-sys:{test_seed()}")
    watch = PortWatch(dut, "sys_ar", "sys_r")

    async def run_round(round_index, mark):
        address = BASES[0] + 0x400 * round_index
        commit_delay, open_delay = rng.randint(*COMMIT_DELAY), rng.randint(*OPEN_DELAY)
        first = len(watch.beats)
        commit = await start_switch(bench, 0)
        hold(env.sys.read_if.r_channel)
        blocker = env.sys.init_read(BASES[2] + 0x100, 8 * SYS_BEATS, arid=5)
        await watch.next_accept()
        held = env.sys.init_read(address, 8 * SYS_BEATS, arid=5)
        await watch.next_accept()
        committing, commit_at = await commit_between(bench, commit, commit_delay, open_delay)
        release(env.sys.read_if.r_channel)
        await blocker.wait()
        await held.wait()
        await committing

        beats = watch.beats[first:]
        problems = beat_problems(bench, beats[:SYS_BEATS], BASES[2] + 0x100, f"round {round_index} blocking read")
        beats = beats[SYS_BEATS:]
        problems += beat_problems(bench, beats, address, f"round {round_index} system read at {address:#x}")
        if len(beats) != SYS_BEATS:
            problems.append(f"round {round_index}: {len(beats)} R beats of the held read, {SYS_BEATS} expected")
        dut._log.info("%s: round %d, COMMIT %d cycles after AR, sys_rready open %d cycles later: %d SLVERR beats, "
                      "%d clk/4 traffic bursts, %d problems", TARGET, round_index, commit_delay, open_delay,
                      sum(1 for beat in beats if beat[3] == SLVERR), len(clk4_bursts(env, 0, mark)), len(problems))
        return problems, commit_at

    await failed_switch_rounds(bench, run_round)


@cocotb.test(timeout_time=80, timeout_unit="ms")
async def sys_write_waiting_for_data_across_failed_switch(dut):
    """A system write of CS0 accepted before a switch to clk/4 whose training fails, with its W data sent
    after the COMMIT write: B is OKAY with the data on the device or SLVERR, and no clk/4 traffic burst."""
    bench = await bench_with_failing_clk4(dut)
    env = bench.env
    rng = random.Random(f"ratio-fail-write:{test_seed()}")
    watch = PortWatch(dut, "sys_aw")

    async def run_round(round_index, mark):
        address = BASES[0] + 0x3000 + 0x200 * round_index
        commit_delay, open_delay = rng.randint(*COMMIT_DELAY), rng.randint(*OPEN_DELAY)
        device_writes = len(env.device(0).write_log)
        data = bytes(rng.randrange(256) for _ in range(8 * SYS_BEATS))
        commit = await start_switch(bench, 0)
        hold(env.sys.write_if.w_channel)
        event = env.sys.init_write(address, data, awid=2)
        await watch.next_accept()
        committing, commit_at = await commit_between(bench, commit, commit_delay, open_delay)
        release(env.sys.write_if.w_channel)
        await event.wait()
        await committing

        resp = event.data.resp
        problems = await write_problems(bench, address, data, resp, f"round {round_index}")
        dut._log.info("%s: round %d, COMMIT %d cycles after AW, W sent %d cycles later: B %s, %d device byte writes, "
                      "%d clk/4 traffic bursts", TARGET, round_index, commit_delay, open_delay, resp.name,
                      len(env.device(0).write_log) - device_writes, len(clk4_bursts(env, 0, mark)))
        return problems, commit_at

    await failed_switch_rounds(bench, run_round)


@cocotb.test(timeout_time=80, timeout_unit="ms")
async def sys_write_part_data_across_failed_switch(dut):
    """A system write of CS0 with part of its W data sent before the COMMIT write of a switch to clk/4 whose
    training fails, and the rest after: B is OKAY with the data on the device or SLVERR, and no clk/4 traffic
    burst."""
    bench = await bench_with_failing_clk4(dut)
    env = bench.env
    rng = random.Random(f"ratio-fail-part:{test_seed()}")

    async def run_round(round_index, mark):
        address = BASES[0] + 0x3800 + 0x200 * round_index
        sent = rng.randint(1, SYS_BEATS - 1)
        commit_delay, open_delay = rng.randint(*COMMIT_DELAY), rng.randint(*OPEN_DELAY)
        data = bytes(rng.randrange(256) for _ in range(8 * SYS_BEATS))
        commit = await start_switch(bench, 0)
        finish = await start_partial_write(env, address, data, sent, awid=3)
        committing, commit_at = await commit_between(bench, commit, commit_delay, open_delay)
        resp = await finish
        await committing

        problems = await write_problems(bench, address, data, resp, f"round {round_index}")
        dut._log.info("%s: round %d, %d of %d W beats before the COMMIT write, COMMIT %d cycles after the last of "
                      "them, the rest %d cycles later: B %s, %d clk/4 traffic bursts", TARGET, round_index, sent,
                      SYS_BEATS, commit_delay, open_delay, resp.name, len(clk4_bursts(env, 0, mark)))
        return problems, commit_at

    await failed_switch_rounds(bench, run_round)
