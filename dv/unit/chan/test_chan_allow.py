from collections import deque

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, Timer

from allow_env import ALLOW_FRAC, AllowEnv
from chan_model import byte_order, write_words

SCALE = 1 << ALLOW_FRAC


def gained(share, cycles):
    return share * cycles / SCALE


async def trained(dut, seed, share, cfg=None, cs1=None):
    """Reset with the given share, train CS0 and return the environment. ``cs1`` overrides the
    configuration of CS1, which stays untrained and unprobed."""
    env = AllowEnv(dut, seed, cfg=cfg, share=share)
    if cs1:
        for key, value in cs1.items():
            setattr(env.cfg[1], key, value)
    await env.start()
    await env.train(0)
    return env


async def probe_window(env, period, cycles, cs_mask=0b01):
    env.tracking(period, cs_mask)
    start = env.now
    await env.wait_cycles(cycles)
    env.tracking(0, 0)
    await env.wait_cycles(200)
    return start


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def level_and_cap(dut):
    """From reset the level gains SHARE / 4096 cycle per cycle, reads its whole cycles and stops at the
    cap, the larger bound of the enabled CS. No probe runs, so nothing is charged."""
    share = 200
    env = AllowEnv(dut, 60, share=share)
    env.cfg[1].ck_div = 1
    env.cfg[1].cs_max = 400
    await env.start()
    cap = env.cap()
    assert cap == max(env.bound(0), env.bound(1)) == 121, f"cap {cap}"
    await env.wait_cycles(cap * SCALE // share + 500)
    levels = env.levels
    assert max(levels) == cap and levels[-1] == cap, f"level reached {max(levels)}, ends at {levels[-1]}, cap {cap}"

    # Below the cap the level is floor(share * (t - t0) / 4096) for one start cycle t0 near the reset
    rising = [t for t, level in enumerate(levels) if level < cap]
    fits = [t0 for t0 in range(-20, 60)
            if all(levels[t] == max(0, share * (t - t0)) // SCALE for t in rising)]
    assert fits, f"level not a steady gain of {share}/4096: {levels[:8]} ... {levels[rising[-1] - 4:rising[-1] + 2]}"

    # With the share at 0 the level stays at the cap
    dut.cfg_allow_share.value = 0
    await env.wait_cycles(300)
    assert set(env.levels[-280:]) == {cap}
    env.check_phy()


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def probe_charge(dut):
    """Each probe pays its full channel time, from CS# fall to the end of the CS# high minimum or of the
    read path's drain after its last word. At fixed latency 6 and clk/2 that is 39 + r + 3 cycles, r the
    receive delay. CS1 at clk/4 raises the cap above the bound of CS0, so every probe starts below the cap
    and the level's change across a probe is its gain less the charge."""
    share = 255
    env = await trained(dut, 61, share, cs1=dict(ck_div=1))
    assert env.cap() > env.bound(0)
    start = await probe_window(env, 400, 12000)
    probes = env.probes(start)
    assert len(probes) >= 8, f"{len(probes)} probes"
    delay = env.phy.rx_delay
    hmin = max(env.cfg[0].hmin, 1)
    bad = []
    measured = 0
    for burst in probes:
        time = env.channel_time(burst)
        low = burst.rise - burst.fall
        if low != 39 or time != 39 + delay + 3:
            bad.append(f"probe at {burst.fall}: CS# low {low}, channel time {time}, receive delay {delay}")
            continue
        before = burst.fall - 8 - hmin
        after = burst.fall + time + 8
        # At the cap the level gains nothing, so only probes that start below it show their charge
        if env.levels[before] >= env.cap() - 1:
            continue
        measured += 1
        charge = env.levels[before] - env.levels[after] + gained(share, after - before)
        if abs(charge - time) > 1.5:
            bad.append(f"probe at {burst.fall}: charged about {charge:.1f} cycles, channel time {time}")
    assert not bad, "; ".join(bad[:4])
    assert measured >= 6, f"only {measured} probes started below the cap"
    env.check_phy()


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def probe_charge_hmin(dut):
    """With a CS# high minimum of 15 and the PHY's longest receive delay checked by the same rule, the
    charge follows the channel time as the PHY shows it."""
    share = 255
    env = await trained(dut, 62, share, cfg=dict(hmin=15), cs1=dict(ck_div=1))
    start = await probe_window(env, 400, 12000)
    probes = env.probes(start)
    assert len(probes) >= 8, f"{len(probes)} probes"
    bad = []
    for burst in probes:
        time = env.channel_time(burst)
        assert time <= env.bound(0), f"probe at {burst.fall}: channel time {time} over the bound {env.bound(0)}"
        before = burst.fall - 8 - 15
        after = burst.fall + time + 8
        if env.levels[before] >= env.cap() - 1:
            continue
        charge = env.levels[before] - env.levels[after] + gained(share, after - before)
        if abs(charge - time) > 1.5:
            bad.append(f"probe at {burst.fall}: charged about {charge:.1f} cycles, channel time {time}")
    assert not bad, "; ".join(bad[:4])
    env.check_phy()


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def no_probe_while_short(dut):
    """With a small share the probes due every 200 cycles wait for the allowance: none starts below its
    bound, and in any window the probes take no more than the share of its cycles plus the cap."""
    share = 24
    env = await trained(dut, 63, share)
    bound = env.bound(0)
    start = await probe_window(env, 200, 40000)
    probes = env.probes(start)
    assert 2 <= len(probes), f"{len(probes)} probes"
    short = []
    for burst in probes:
        taken = max(env.levels[burst.fall - 12 - max(env.cfg[0].hmin, 1):burst.fall + 1])
        if taken < bound:
            short.append(f"probe at {burst.fall} with the level at most {taken}, bound {bound}")
    assert not short, "; ".join(short[:4])
    cap = env.cap()
    for first in range(len(probes)):
        spent = 0
        for burst in probes[first:]:
            spent += env.channel_time(burst)
            window = burst.fall + env.channel_time(burst) - probes[first].fall
            assert spent <= gained(share, window) + cap, \
                f"probes took {spent} of {window} cycles from the probe at {probes[first].fall}"
    gaps = [b.fall - a.fall for a, b in zip(probes, probes[1:])]
    least = min(env.channel_time(burst) for burst in probes) * SCALE // share
    assert all(gap >= least for gap in gaps), f"probe gaps {gaps}, the share pays one per {least} cycles"
    env.check_phy()


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def no_share_no_probe(dut):
    """With SHARE = 0 the level stays 0 and no tracker probe runs, while training is not held back."""
    env = await trained(dut, 64, 0)
    start = await probe_window(env, 200, 15000)
    assert not env.probes(start), f"{len(env.probes(start))} probes with SHARE = 0"
    assert set(env.levels) == {0}
    assert int(dut.dt_probes.value) == 0
    env.check_phy()


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def cap_limits_burst(dut):
    """After a long wait at the cap a full allowance pays for one probe, so probes due together do not
    bunch: both CS trained and due at once take turns at the rate the share pays for."""
    share = 64
    env = await trained(dut, 65, share)
    await env.train(1)
    cap = env.cap()
    await env.wait_cycles(cap * SCALE // share + 200)
    assert env.levels[-1] == cap
    start = await probe_window(env, 150, 8000, cs_mask=0b11)
    probes = env.probes(start)
    assert len(probes) >= 2
    first, second = probes[0], probes[1]
    wait = (env.channel_time(first) + env.bound(second.cs) - cap) * SCALE // share
    assert second.fall - first.fall >= wait - 2, \
        f"second probe {second.fall - first.fall} cycles after the first, the allowance needs {wait}"
    env.check_phy()


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def cap_follows_configuration(dut):
    """The cap follows the configuration within 4 cycles. When CS1 goes from clk/4 to clk/2 the cap falls
    from 121 to 79 cycles. The level gathered under the old cap is kept, but it gains nothing more while it
    lies at or above the new cap."""
    share = 255
    env = AllowEnv(dut, 67, share=share)
    env.cfg[1].ck_div = 1
    await env.start()
    high = env.cap()
    await env.wait_cycles(high * SCALE // share + 200)
    assert env.levels[-1] == high == 121
    env.cfg[1].ck_div = 0
    env.apply_cfg()
    low = env.cap()
    changed = env.now
    await env.wait_cycles(200)
    after = env.levels[changed + 5:]
    assert low == 79
    assert max(after) <= high, f"level up to {max(after)} after the cap fell from {high} to {low}"
    assert all(later <= earlier for earlier, later in zip(after, after[1:])), \
        f"level grew above the fallen cap of {low}: {sorted(set(after))}"
    env.check_phy()


async def feed_writes(env, cs, stop):
    """Keep writes of ``cs`` queued back to back until ``stop`` is set. A write is queued once all of its
    words sit in the write buffer, and every word is announced on wb_load a cycle before its push."""
    dut = env.dut
    rng = env.rng
    words = deque()
    entries = deque()  # [address, bytes, words still to push]
    announced = False
    while not stop:
        await FallingEdge(dut.clk)
        if len(entries) < 2:
            count = rng.randint(16, 96)
            addr = rng.randrange(0, 0x8000 - count)
            data = bytes(rng.getrandbits(8) for _ in range(count))
            new = write_words(byte_order(addr, count), data)
            words.extend(new)
            entries.append([addr, count, len(new)])
        head = entries[0] if entries[0][2] == 0 else None
        dut.enq_valid.value = int(head is not None)
        if head is not None:
            dut.enq_write.value = 1
            dut.enq_src.value = 0
            dut.enq_tag.value = 0
            dut.enq_cs.value = cs
            dut.enq_addr.value = head[0]
            dut.enq_len.value = head[1] - 1
            dut.enq_wrap_lg.value = 0
        push = bool(words) and announced
        dut.wb_push.value = int(push)
        if push:
            dut.wb_data.value, dut.wb_strb.value = words[0]
        announced = bool(words)
        dut.wb_load.value = int(announced)
        await Timer(1, unit="ns")
        if head is not None and int(dut.enq_ready.value):
            entries.popleft()
        if push and int(dut.wb_ready.value):
            words.popleft()
            for entry in entries:
                if entry[2] > 0:
                    entry[2] -= 1
                    break
    dut.enq_valid.value = 0
    dut.wb_load.value = 0
    dut.wb_push.value = 0


@cocotb.test(timeout_time=80, timeout_unit="ms")
async def probe_after_close_hmin_of_ended_cs(dut):
    """CS0 at clk/4 with HMIN 15 carries back-to-back writes, and CS1 at clk/2 with HMIN 4 is probed. Each
    time a CS1 probe is taken after a CS0 burst, pm_close rises in the next cycle, the latest a probe can be
    taken after pwr_req. Both CS# stay high for HMIN 15 of CS0 before the probe, and its CS# falls at most
    6 + 15 cycles after the clock edge that pm_close follows by two cycles."""
    env = AllowEnv(dut, 68, share=255)
    env.cfg[0].ck_div, env.cfg[0].hmin = 1, 15
    env.cfg[1].ck_div, env.cfg[1].hmin = 0, 4
    await env.start()
    await env.train(0)
    await env.train(1)
    stop = []
    writer = cocotb.start_soon(feed_writes(env, 0, stop))
    env.tracking(300, cs_mask=0b10)
    arb = dut.u_mnt_arb
    cases = []
    ended_cs = rise = None
    cs_n_prev = 3
    taken = closed = reopen = None
    now = 0
    while len(cases) < 6:
        await FallingEdge(dut.clk)
        now += 1
        assert now < 400_000, f"only {len(cases)} CS1 probes taken after a CS0 burst"
        if taken is not None and closed is None:
            dut.pm_close.value = 1
            closed = now
        if reopen == now:
            dut.pm_close.value = 0
            taken = closed = reopen = None
        await ReadOnly()
        cs_n = int(dut.phy_cs_n.value)
        if cs_n_prev == 3 and cs_n != 3 and closed is not None and reopen is None:
            cases.append(dict(fall=now, closed=closed, cs=0 if cs_n == 2 else 1, rise=rise))
            reopen = now + 80
        if cs_n != 3:
            ended_cs = 0 if cs_n == 2 else 1
        elif cs_n_prev != 3:
            rise = now
        cs_n_prev = cs_n
        if taken is None and int(arb.dt_op_ready.value) and int(arb.dt_op_cs.value) == 1 and ended_cs == 0:
            taken = now
    stop.append(True)
    await writer
    dut.pm_close.value = 0
    await env.wait_cycles(400)

    # The last probe is taken in the cycle after the edge E, and pm_close is high from E + 2
    hold = max(env.cfg[0].hmin, 1)
    bad = []
    for case in cases:
        edge = case["closed"] - 2
        high = case["fall"] - case["rise"]
        if case["cs"] != 1 or high < hold or case["fall"] - edge > 6 + hold:
            bad.append(f"probe of CS{case['cs']} fell at {case['fall']}, {high} cycles after CS0 rose and "
                       f"{case['fall'] - edge} after the edge before pm_close")
    assert not bad, "; ".join(bad)
    late = [case["fall"] - (case["closed"] - 2) for case in cases]
    dut._log.info("CS1 probes fell %s cycles after the edge before pm_close, %s cycles after CS0 rose", late,
                  [case["fall"] - case["rise"] for case in cases])
    assert max(late) > 6 + max(env.cfg[1].hmin, 1), f"no probe waited out HMIN of CS0 after pm_close: {late}"
    env.check_phy()
