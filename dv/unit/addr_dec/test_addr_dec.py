"""Decoder tests: region lookups, enqueue arbitration and fairness, prefetch drops, invalidation timing."""
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

import addr_dec_model as am

CLK_NS = 3


def random_cfgs(rng, window=32):
    """Regions packed into a small window so that they overlap and abut often."""
    cfgs = []
    for _ in range(am.NUM_CS):
        size_lg = rng.choice([0, 0, 1, 2, 3, 4, 15])
        cfgs.append(am.CsConfig(rng.randrange(window) | rng.choice([0, 0x10000]), size_lg,
                                int(rng.random() < 0.8), int(rng.random() < 0.8)))
    return cfgs


def apply_cfgs(dut, cfgs):
    dut.rg_cs_base.value = sum(c.base << (20 * i) for i, c in enumerate(cfgs))
    dut.rg_cs_size_lg.value = sum(c.size_lg << (4 * i) for i, c in enumerate(cfgs))
    dut.rg_cs_en.value = sum(c.en << i for i, c in enumerate(cfgs))
    dut.rg_cs_valid.value = sum(c.valid << i for i, c in enumerate(cfgs))


def random_addr(rng, cfgs):
    if rng.random() < 0.7:
        cfg = rng.choice(cfgs)
        return (cfg.base >> cfg.size_lg << cfg.size_lg << 12) + rng.randrange(4096 << min(cfg.size_lg, 6))
    return rng.getrandbits(32) if rng.random() < 0.5 else rng.randrange(64 << 12)


def field(dut, port, index, width):
    return int(getattr(dut, port).value) >> (index * width) & ((1 << width) - 1)


async def watchdog(dut, cycles):
    for _ in range(cycles):
        await RisingEdge(dut.clk)
    raise AssertionError(f"watchdog: test still running after {cycles} cycles")


async def assertion_watch(dut):
    """Fail the test at the first cycle in which the bound checker counted a failed assertion."""
    while True:
        await RisingEdge(dut.clk)
        await ReadOnly()
        check_assertions(dut)


def check_assertions(dut):
    failed = int(dut.u_chk.fail_count.value)
    assert failed == 0, f"{failed} checker assertions failed"


async def setup(dut, watchdog_cycles):
    Clock(dut.clk, CLK_NS, unit="ns").start()
    cocotb.start_soon(watchdog(dut, watchdog_cycles))
    cocotb.start_soon(assertion_watch(dut))
    for name in ("rg_hold", "rg_wr_hold", "pm_close", "sp_rrq_valid", "sp_wrq_valid", "xb_xrq_valid", "ch_enq_ready",
                 "sp_arl_addr", "sp_awl_addr", "xp_xl_addr"):
        getattr(dut, name).value = 0
    drive_requests(dut, None, None, None)
    apply_cfgs(dut, [am.CsConfig(0, 0, 0, 0)] * am.NUM_CS)
    dut.rst_n.value = 0
    for _ in range(3):
        await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1


def drive_requests(dut, rd, wr, xip):
    dut.sp_rrq_valid.value = int(rd is not None)
    dut.sp_wrq_valid.value = int(wr is not None)
    dut.xb_xrq_valid.value = int(xip is not None)
    if rd is not None:
        dut.sp_rrq_cs.value, dut.sp_rrq_addr.value = rd["cs"], rd["addr"]
        dut.sp_rrq_len.value, dut.sp_rrq_wrap_lg.value, dut.sp_rrq_id.value = rd["len"], rd["wrap_lg"], rd["id"]
    else:
        dut.sp_rrq_cs.value = dut.sp_rrq_addr.value = dut.sp_rrq_len.value = 0
        dut.sp_rrq_wrap_lg.value = dut.sp_rrq_id.value = 0
    if wr is not None:
        dut.sp_wrq_cs.value, dut.sp_wrq_addr.value = wr["cs"], wr["addr"]
        dut.sp_wrq_len.value, dut.sp_wrq_wrap_lg.value, dut.sp_wrq_id.value = wr["len"], wr["wrap_lg"], wr["id"]
    else:
        dut.sp_wrq_cs.value = dut.sp_wrq_addr.value = dut.sp_wrq_len.value = 0
        dut.sp_wrq_wrap_lg.value = dut.sp_wrq_id.value = 0
    if xip is not None:
        dut.xb_xrq_cs.value, dut.xb_xrq_addr.value = xip["cs"], xip["addr"]
        dut.xb_xrq_prefetch.value, dut.xb_xrq_line.value = int(xip["prefetch"]), xip["line"]
    else:
        dut.xb_xrq_cs.value = dut.xb_xrq_addr.value = dut.xb_xrq_prefetch.value = dut.xb_xrq_line.value = 0


def check_cycle(dut, exp, cycle):
    tag = f"cycle {cycle}"
    assert int(dut.ad_rrq_ready.value) == exp["rd_ready"], f"{tag}: ad_rrq_ready"
    assert int(dut.ad_wrq_ready.value) == exp["wr_ready"], f"{tag}: ad_wrq_ready"
    assert int(dut.ad_xrq_ready.value) == exp["xip_ready"], f"{tag}: ad_xrq_ready"
    assert int(dut.ad_xrq_drop.value) == exp["drop"], f"{tag}: ad_xrq_drop"
    assert int(dut.ad_rrq_refused.value) == exp["refused"], f"{tag}: ad_rrq_refused"
    cs_use = sum(int(c.en and c.valid) << i for i, c in enumerate(exp["cfgs"]))
    assert int(dut.ad_cs_ok.value) == cs_use, f"{tag}: ad_cs_ok"
    wr_hold = int(dut.rg_wr_hold.value)
    held = sum((wr_hold >> (cs // 2) & 1) << cs for cs in range(am.NUM_CS))
    assert int(dut.ad_cs_held.value) == held, f"{tag}: ad_cs_held"
    assert int(dut.ad_inv_valid.value) == exp["inv"], f"{tag}: ad_inv_valid"
    for ch in range(am.NUM_CH):
        entry = exp["enq"][ch]
        assert field(dut, "ad_enq_valid", ch, 1) == (entry is not None), f"{tag}: ad_enq_valid[{ch}]"
        if entry is None:
            continue
        got = {
            "write": field(dut, "ad_enq_write", ch, 1),
            "src": field(dut, "ad_enq_src", ch, 2),
            "tag": field(dut, "ad_enq_tag", ch, 4),
            "cs": field(dut, "ad_enq_cs", ch, 1),
            "addr": field(dut, "ad_enq_addr", ch, 28),
            "len": field(dut, "ad_enq_len", ch, 11),
            "wrap_lg": field(dut, "ad_enq_wrap_lg", ch, 3),
        }
        for key, value in got.items():
            assert value == entry[key], f"{tag}: channel {ch} {key} {value:#x}, expected {entry[key]:#x}"


@cocotb.test()
async def lookups(dut):
    """Hit, usable and CS of the three lookups, with overlapping and disabled regions."""
    rng = random.Random(0xADD)
    await setup(dut, 20000)
    for _ in range(300):
        cfgs = random_cfgs(rng)
        apply_cfgs(dut, cfgs)
        for _ in range(10):
            addrs = [random_addr(rng, cfgs) for _ in range(3)]
            dut.sp_arl_addr.value, dut.sp_awl_addr.value, dut.xp_xl_addr.value = addrs
            await Timer(1, "ns")
            for prefix, addr in zip(("ad_arl", "ad_awl", "ad_xl"), addrs):
                hit, ok, cs = am.lookup(cfgs, addr)
                assert int(getattr(dut, prefix + "_hit").value) == hit, f"{prefix} hit at {addr:#x}"
                if hit:
                    assert int(getattr(dut, prefix + "_ok").value) == ok, f"{prefix} ok at {addr:#x}"
                    assert int(getattr(dut, prefix + "_cs").value) == cs, f"{prefix} cs at {addr:#x}"
    check_assertions(dut)


def new_request(rng, cfgs, kind, line_pool):
    cs = rng.randrange(am.NUM_CS)
    cfg = cfgs[cs]
    base = cfg.base >> cfg.size_lg << cfg.size_lg << 12
    req = {"cs": cs, "addr": base + rng.randrange(4096 << cfg.size_lg), "len": rng.randrange(2048),
           "wrap_lg": rng.choice([0, 0, 4, 5, 6, 7]), "id": rng.randrange(8)}
    if kind == am.XIP:
        req["prefetch"] = rng.random() < 0.4
        req["line"] = rng.choice(line_pool)
        req["addr"] &= ~(63 if req["prefetch"] else 7)
        if req["prefetch"] and rng.random() < 0.3:
            req["addr"] = random_addr(rng, cfgs) & ~63  # may leave the CS
    return req


async def run_random(dut, rng, cycles, cfgs, p_new, p_ready, p_hold, p_close, stats):
    arb = stats["arb"]
    pending = [None, None, None]
    for cycle in range(cycles):
        await FallingEdge(dut.clk)
        for kind in range(3):
            if pending[kind] is None and rng.random() < p_new[kind]:
                pending[kind] = new_request(rng, cfgs, kind, list(range(8)))
        hold = sum(int(rng.random() < p_hold) << ch for ch in range(am.NUM_CH))
        # new write chunks are held from before the hold until it ends
        wr_hold = hold | sum(int(rng.random() < p_hold) << ch for ch in range(am.NUM_CH))
        close = int(rng.random() < p_close)
        ready = sum(int(rng.random() < p_ready) << ch for ch in range(am.NUM_CH))
        dut.rg_hold.value, dut.pm_close.value, dut.ch_enq_ready.value = hold, close, ready
        dut.rg_wr_hold.value = wr_hold
        drive_requests(dut, *pending)
        exp = arb.cycle(cfgs, *pending, hold=hold, close=close, ready=ready)
        exp["cfgs"] = cfgs
        await ReadOnly()
        check_cycle(dut, exp, cycle)
        if exp["inv"]:
            wr = pending[am.WR]
            assert int(dut.ad_inv_addr.value) == wr["addr"] >> wr["wrap_lg"] << wr["wrap_lg"]
            assert int(dut.ad_inv_len.value) == pending[am.WR]["len"]
            stats["inv"] += 1
        if exp["drop"]:
            stats["drop"] += 1
        for ch in range(am.NUM_CH):
            entry = exp["enq"][ch]
            if entry is not None and ready >> ch & 1:
                stats["grants"][ch][entry["source"]] += 1
        for kind, key in enumerate(("rd_ready", "wr_ready", "xip_ready")):
            if exp[key]:
                pending[kind] = None
        if exp["refused"]:
            stats["refused"] = stats.get("refused", 0) + 1
            pending[am.RD] = None
        await RisingEdge(dut.clk)


@cocotb.test()
async def arbitration_random(dut):
    """Random sources, channel backpressure, holds and closes against the model, cycle by cycle."""
    rng = random.Random(0xA4B)
    await setup(dut, 40000)
    stats = {"arb": am.Arbiter(), "inv": 0, "drop": 0, "grants": [[0, 0, 0], [0, 0, 0]]}
    for _ in range(12):
        cfgs = random_cfgs(rng)
        for cfg in cfgs:
            cfg.en = cfg.valid = 1 if rng.random() < 0.9 else 0
        apply_cfgs(dut, cfgs)
        await run_random(dut, rng, 1000, cfgs, p_new=(0.5, 0.5, 0.5), p_ready=0.6, p_hold=0.1,
                         p_close=0.1, stats=stats)
    dut._log.info("grants %s, invalidations %d, drops %d, refused reads %d", stats["grants"], stats["inv"],
                  stats["drop"], stats.get("refused", 0))
    assert stats["inv"] > 500 and stats["drop"] > 200 and stats.get("refused", 0) > 50
    check_assertions(dut)


@cocotb.test()
async def fairness(dut):
    """Three sources always asking for one channel share it in turn; prefetches wait for a free slot."""
    await setup(dut, 5000)
    cfgs = [am.CsConfig(i * 16, 4, 1, 1) for i in range(am.NUM_CS)]
    apply_cfgs(dut, cfgs)
    dut.ch_enq_ready.value = 0b11
    order = []
    rd = {"cs": 1, "addr": 0x10040, "len": 7, "wrap_lg": 0, "id": 3}
    wr = {"cs": 0, "addr": 0x00200, "len": 511, "wrap_lg": 0, "id": 5}
    fill = {"cs": 1, "addr": 0x10108, "prefetch": False, "line": 2}
    pf = {"cs": 1, "addr": 0x10140, "prefetch": True, "line": 6}
    for cycle in range(300):
        await FallingEdge(dut.clk)
        xip = fill if cycle < 150 else pf
        drive_requests(dut, rd, wr, xip)
        await ReadOnly()
        granted = [s for s, sig in enumerate((dut.ad_rrq_ready, dut.ad_wrq_ready)) if int(sig.value)]
        if int(dut.ad_xrq_ready.value):
            assert not int(dut.ad_xrq_drop.value)
            granted.append(am.XIP)
        assert len(granted) == 1, f"cycle {cycle}: granted {granted}"
        order.append(granted[0])
        await RisingEdge(dut.clk)
    fills = order[:150]
    for source in range(3):
        assert abs(fills.count(source) - 50) <= 1, f"source {source}: {fills.count(source)} of 150 grants"
    assert all(fills[i] != fills[i + 1] for i in range(149)), "a source won twice in a row"
    assert am.XIP not in order[150:], "a prefetch took a slot that a system request wanted"
    check_assertions(dut)


@cocotb.test()
async def prefetch_and_invalidation(dut):
    """Prefetch drops in the request cycle; invalidation exactly with the write chunk's acceptance."""
    await setup(dut, 5000)
    cfgs = [am.CsConfig(0x000, 2, 1, 1), am.CsConfig(0x004, 2, 1, 1),
            am.CsConfig(0x008, 2, 1, 0), am.CsConfig(0x00C, 2, 1, 1)]
    apply_cfgs(dut, cfgs)
    dut.ch_enq_ready.value = 0b11

    async def one_cycle(rd, wr, xip, hold=0, close=0, ready=0b11):
        await FallingEdge(dut.clk)
        dut.rg_hold.value, dut.pm_close.value, dut.ch_enq_ready.value = hold, close, ready
        drive_requests(dut, rd, wr, xip)
        await ReadOnly()
        result = {k: int(getattr(dut, k).value) for k in
                  ("ad_xrq_ready", "ad_xrq_drop", "ad_wrq_ready", "ad_inv_valid", "ad_enq_valid")}
        await RisingEdge(dut.clk)
        return result

    # prefetch into the next CS, into an unusable CS, and with the source closed
    leave = {"cs": 0, "addr": 0x4000, "prefetch": True, "line": 1}
    unusable = {"cs": 2, "addr": 0x8040, "prefetch": True, "line": 1}
    inside = {"cs": 0, "addr": 0x3FC0, "prefetch": True, "line": 1}
    for xip, close, dropped in ((leave, 0, 1), (unusable, 0, 1), (inside, 1, 1), (inside, 0, 0)):
        r = await one_cycle(None, None, xip, close=close, ready=0b00 if dropped else 0b11)
        assert r["ad_xrq_ready"] == 1 and r["ad_xrq_drop"] == dropped, (xip, close, r)
        assert r["ad_enq_valid"] == (0 if dropped else 1)
    # a dropped prefetch is answered even while its channel is held and full
    r = await one_cycle(None, None, leave, hold=0b11, ready=0b00)
    assert r["ad_xrq_ready"] == 1 and r["ad_xrq_drop"] == 1

    # the write chunk waits on a full queue: no invalidation until it enters
    wr = {"cs": 3, "addr": 0xC200, "len": 511, "wrap_lg": 0, "id": 4}
    for _ in range(5):
        r = await one_cycle(None, wr, None, ready=0b01)
        assert r["ad_wrq_ready"] == 0 and r["ad_inv_valid"] == 0
    r = await one_cycle(None, wr, None, hold=0b10, ready=0b11)
    assert r["ad_wrq_ready"] == 0 and r["ad_inv_valid"] == 0
    r = await one_cycle(None, wr, None, ready=0b11)
    assert r["ad_wrq_ready"] == 1 and r["ad_inv_valid"] == 1

    # a fill racing the write on the same channel: only the accepted one counts
    fill = {"cs": 3, "addr": 0xC208, "prefetch": False, "line": 0}
    accepted = []
    for _ in range(4):
        r = await one_cycle(None, wr, fill, ready=0b10)
        assert r["ad_inv_valid"] == r["ad_wrq_ready"]
        assert r["ad_wrq_ready"] + r["ad_xrq_ready"] == 1
        accepted.append("wr" if r["ad_wrq_ready"] else "fill")
    assert accepted.count("wr") == 2 and accepted.count("fill") == 2, accepted
    check_assertions(dut)


@cocotb.test()
async def usable_at_enqueue(dut):
    """A read or fill decoded before its CS lost VALID under a commit hold is refused at enqueue."""
    await setup(dut, 5000)
    cfgs = [am.CsConfig(i * 4, 2, 1, 1) for i in range(am.NUM_CS)]
    apply_cfgs(dut, cfgs)
    dut.ch_enq_ready.value = 0b11
    rd = {"cs": 0, "addr": 0x0040, "len": 7, "wrap_lg": 0, "id": 2}
    fill = {"cs": 0, "addr": 0x0400, "prefetch": False, "line": 3}
    wr = {"cs": 1, "addr": 0x4200, "len": 15, "wrap_lg": 0, "id": 1}

    async def one_cycle(rd, xip, hold):
        await FallingEdge(dut.clk)
        dut.rg_hold.value = dut.rg_wr_hold.value = hold
        drive_requests(dut, rd, None, xip)
        await ReadOnly()
        result = {k: int(getattr(dut, k).value) for k in
                  ("ad_rrq_ready", "ad_rrq_refused", "ad_xrq_ready", "ad_xrq_drop", "ad_enq_valid",
                   "ad_cs_ok", "ad_cs_held")}
        await RisingEdge(dut.clk)
        return result

    # held by a commit: nothing enters and nothing is refused, whatever VALID reads
    for valid in (1, 0):
        cfgs[0].valid = valid
        apply_cfgs(dut, cfgs)
        r = await one_cycle(rd, fill, hold=0b01)
        assert r["ad_enq_valid"] & 1 == 0 and not r["ad_rrq_refused"] and not r["ad_xrq_ready"], r
        assert r["ad_cs_held"] == 0b0011 and r["ad_cs_ok"] == 0b1111 - (1 - valid), r

    # the switch ended with VALID cleared: both are answered locally, none enters the queue
    r = await one_cycle(rd, None, hold=0)
    assert r == dict(r, ad_rrq_ready=0, ad_rrq_refused=1, ad_enq_valid=0), r
    r = await one_cycle(None, fill, hold=0)
    assert r == dict(r, ad_xrq_ready=1, ad_xrq_drop=1, ad_enq_valid=0), r

    # a disabled CS is refused the same way
    cfgs[0].valid, cfgs[0].en = 1, 0
    apply_cfgs(dut, cfgs)
    r = await one_cycle(rd, fill, hold=0)
    assert r["ad_rrq_refused"] and r["ad_xrq_drop"] and r["ad_enq_valid"] == 0, r

    # usable again: both enter their channel
    cfgs[0].en = 1
    apply_cfgs(dut, cfgs)
    r = await one_cycle(rd, None, hold=0)
    assert r == dict(r, ad_rrq_ready=1, ad_rrq_refused=0, ad_enq_valid=1), r
    r = await one_cycle(None, fill, hold=0)
    assert r == dict(r, ad_xrq_ready=1, ad_xrq_drop=0, ad_enq_valid=1), r

    # the other channel's write is not affected by CS 0
    await FallingEdge(dut.clk)
    cfgs[0].valid = 0
    apply_cfgs(dut, cfgs)
    drive_requests(dut, None, wr, None)
    await ReadOnly()
    assert int(dut.ad_wrq_ready.value) == 1
    check_assertions(dut)
