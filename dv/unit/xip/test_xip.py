import itertools
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, Timer
from cocotbext.axi import AxiBurstType, AxiMasterRead, AxiReadBus

from xip_model import (DECERR, FIXED, INCR, LINE_BYTES, OKAY, SLVERR, WRAP,
                       Region, XipEnv)

CLOCK_NS = 3
CS0 = 0x1000_0000
CS1 = 0x1000_2000
CS2 = 0x2000_0000
CS3 = 0x3000_0000
UNMAPPED = 0x5000_0000


# SET-UP AND HELPERS

async def start(dut, salt, pf_depth=0, with_master=True, regions=None):
    rng = random.Random(cocotb.RANDOM_SEED * 1000 + salt)
    env = XipEnv(dut, rng, regions)
    env.init_inputs()
    dut.pf_depth.value = pf_depth
    dut.x_arvalid.value = 0
    dut.x_rready.value = 0
    dut.rst_n.value = 0
    cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
    cocotb.start_soon(env.drive())
    cocotb.start_soon(env.monitor())
    master = None
    if with_master:
        master = AxiMasterRead(AxiReadBus.from_prefix(dut, "x"), dut.clk, dut.rst_n,
                               reset_active_level=False)
    await ClockCycles(dut.clk, 4)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    await RisingEdge(dut.clk)
    return env, master


def issue(master, addr, length, size=3, burst=INCR, arid=0):
    """Start one AXI burst of length+1 beats; returns the completion event."""
    nbytes = 1 << size
    if burst == INCR:
        count = (length + 1) * nbytes - (addr % nbytes)
    else:
        count = (length + 1) * nbytes
    return master.init_read(addr, count, arid=arid, burst=AxiBurstType(burst), size=size)


async def settle(env, master, limit=20000):
    """Wait until every read has returned, failing after `limit` cycles."""
    for _ in range(limit):
        await RisingEdge(env.dut.clk)
        if master.idle() and not env.expected:
            await ClockCycles(env.dut.clk, 2)
            return
    dump_state(env.dut)
    raise AssertionError(f"reads still outstanding after {limit} cycles")


def dump_state(dut):
    """Log the line buffer state, for a hang."""
    buf = dut.u_buf
    for index in range(8):
        cocotb.log.error(
            "line %d state %s tag %s stale %s reader %s pin %s arrived %s", index,
            buf.line_state_q[index].value, buf.line_tag_q[index].value,
            buf.line_stale_q.value[index], buf.line_reader_q.value[index],
            buf.line_pin_q.value[index], buf.line_arrived_q.value)
    for name in ("xp_bt_valid", "xp_bt_addr", "xp_bt_first", "xp_bt_pin", "s2_valid_q",
                 "s2_slot_q", "xb_xrq_valid", "pf_valid_q", "victim_ok"):
        cocotb.log.error("%s = %s", name, getattr(buf, name).value)


def unpause(master):
    """Stop R backpressure; the sink keeps its last pause value otherwise."""
    master.r_channel.set_pause_generator(None)
    master.r_channel.pause = False


async def read(env, master, addr, length, size=3, burst=INCR, arid=0):
    issue(master, addr, length, size, burst, arid)
    await settle(env, master)
    return env.ar_log[-1]


def lines_of(addr, length, size, burst):
    nbytes = 1 << size
    if burst == WRAP:
        container = (length + 1) * nbytes
        base = addr - addr % container
        return {(base + k) // LINE_BYTES for k in range(0, container, 8)}
    first = addr // LINE_BYTES
    last = ((addr // nbytes) * nbytes + (length + 1) * nbytes - 1) // LINE_BYTES
    return set(range(first, last + 1))


def place(rng, region_base, region_size, span, align):
    """A start address inside the region whose burst stays in one 4 KB page."""
    while True:
        addr = region_base + rng.randrange(0, region_size - span)
        addr -= addr % align
        if addr // 4096 == (addr + span - 1) // 4096:
            return addr


# BURSTS

@cocotb.test(timeout_time=2, timeout_unit="ms")
async def bursts_hit_and_miss(dut):
    """Every burst type and size, cold then warm, plus the refused bursts."""
    env, master = await start(dut, 1)
    rng = env.rng
    cases = []
    for size in range(4):
        for length in (0, 1, 2, 3, 7, 8, 15, 16, 31, 63, 255):
            if length == 255 and size in (1, 2):
                continue
            cases.append((INCR, size, length))
        for length in (1, 3, 7, 15):
            cases.append((WRAP, size, length))
    rng.shuffle(cases)
    hits_checked = 0
    for burst, size, length in cases:
        nbytes = 1 << size
        span = (length + 1) * nbytes
        base, extent = rng.choice([(CS0, 0x2000), (CS2, 0x2000), (CS1, 0x1000)])
        if burst == WRAP:
            addr = place(rng, base, extent, span, span) + rng.randrange(length + 1) * nbytes
        else:
            addr = place(rng, base, extent, span + nbytes, nbytes) + rng.randrange(nbytes)
        cold = await read(env, master, addr, length, size, burst, arid=rng.randrange(16))
        before = len(env.demand_requests())
        warm = await read(env, master, addr, length, size, burst, arid=rng.randrange(16))
        if len(lines_of(addr, length, size, burst)) <= 2 and max(cold["resps"]) == OKAY:
            assert len(env.demand_requests()) == before, \
                f"warm read of 0x{addr:08x} missed again"
            assert max(warm["resps"]) == OKAY
            # hits stream one beat per cycle
            assert warm["times"] == list(range(warm["first"], warm["first"] + length + 1)), \
                f"warm read of 0x{addr:08x} returned at {warm['times']}"
            hits_checked += 1
    assert hits_checked > 20

    # refused bursts touch no line and send no request
    before = len(env.requests)
    for length in (0, 3, 15):
        record = await read(env, master, CS0 + 0x100, length, 3, FIXED, arid=5)
        assert record["resps"] == [SLVERR] * (length + 1)
    record = await read(env, master, UNMAPPED + 0x40, 7, 3, INCR, arid=6)
    assert record["resps"] == [DECERR] * 8
    record = await read(env, master, UNMAPPED + 0x40, 3, 2, WRAP, arid=6)
    assert record["resps"] == [DECERR] * 4
    record = await read(env, master, CS3 + 0x80, 3, 3, INCR, arid=7)
    assert record["resps"] == [SLVERR] * 4
    assert len(env.requests) == before, "a refused burst sent a fill request"
    env.check()


async def send_ar(dut, ident, addr, length, size, burst):
    """Drive one AR by hand and hold it until it is taken."""
    await FallingEdge(dut.clk)
    dut.x_arid.value = ident
    dut.x_araddr.value = addr
    dut.x_arlen.value = length
    dut.x_arsize.value = size
    dut.x_arburst.value = burst
    dut.x_arvalid.value = 1
    while True:
        await RisingEdge(dut.clk)
        if int(dut.x_arready.value):
            break
    await FallingEdge(dut.clk)
    dut.x_arvalid.value = 0


@cocotb.test(timeout_time=1, timeout_unit="ms")
async def illegal_bursts(dut):
    """Bursts a master must not send get SLVERR (DECERR when unmapped) and touch no line."""
    env, _ = await start(dut, 10, with_master=False)
    dut.x_rready.value = 1
    cases = [
        (CS0 + 0x100, 7, 4, INCR),  # beat wider than the bus
        (CS0 + 0x100, 2, 3, WRAP),  # wrap of three beats
        (CS0 + 0x104, 3, 3, WRAP),  # unaligned wrap
        (CS0 + 0xFF8, 1, 3, INCR),  # crosses 4 KB
        (CS0 + 0x100, 3, 3, 3),  # reserved burst type
        (UNMAPPED, 1, 3, FIXED),  # unmapped comes first
    ]
    expected = [SLVERR] * (len(cases) - 1) + [DECERR]
    for index, (addr, length, size, burst) in enumerate(cases):
        await send_ar(dut, index, addr, length, size, burst)
    for _ in range(200):
        await RisingEdge(dut.clk)
        if not env.expected:
            break
    assert len(env.ar_log) == len(cases) and not env.expected
    for record, resp in zip(env.ar_log, expected):
        assert record["resps"] == [resp] * (record["len"] + 1), record["resps"]
    assert not env.requests, "a refused burst sent a fill request"
    # a legal read right behind them is served normally
    await send_ar(dut, 9, CS0 + 0x100, 7, 3, INCR)
    for _ in range(300):
        await RisingEdge(dut.clk)
        if not env.expected:
            break
    assert env.ar_log[-1]["resps"] == [OKAY] * 8
    env.check()


@cocotb.test(timeout_time=1, timeout_unit="ms")
async def critical_word_first(dut):
    """The first beat returns while the rest of its line is still on its way."""
    env, master = await start(dut, 2)
    env.ready_prob = 1.0
    env.first_delay = (4, 4)
    env.stall_after_first = 40
    for addr, length, size, burst in ((CS0 + 0x428, 7, 3, WRAP), (CS2 + 0x7B0, 5, 3, INCR),
                                      (CS0 + 0x936, 3, 1, WRAP), (CS2 + 0x13C, 3, 2, WRAP)):
        start_requests = len(env.requests)
        record = await read(env, master, addr, length, size, burst, arid=3)
        demand = env.requests[start_requests]
        assert demand.addr == addr & ~7, f"fill starts at 0x{demand.addr:08x}"
        assert not demand.prefetch
        assert max(record["resps"]) == OKAY
        # the second fill word left the channel 40 cycles after the first
        assert record["first"] < demand.time + 4 + 40, \
            f"first beat at {record['first']}, request at {demand.time}"
    env.check()


# PREFETCH

async def code_fetch(env, master, base, lines, gap):
    for index in range(lines):
        await read(env, master, base + index * LINE_BYTES, 7, 3, INCR, arid=1)
        await ClockCycles(env.dut.clk, gap)


@cocotb.test(timeout_time=3, timeout_unit="ms")
async def prefetch_depths(dut):
    """Sequential code fetch at depth 0, 1 and 2, with the gating rules."""
    env, master = await start(dut, 3)
    env.ready_prob = 0.8
    env.first_delay = (8, 12)
    env.word_gap = (0, 0)
    lines = 16
    for depth, base in ((0, CS2 + 0x000), (1, CS2 + 0x400), (2, CS2 + 0x800)):
        dut.pf_depth.value = depth
        since = env.now
        await code_fetch(env, master, base, lines, 40)
        demand = env.demand_requests(since)
        prefetch = env.prefetch_requests(since)
        fetched = {base // LINE_BYTES + k for k in range(lines)}
        for request in prefetch:
            line = request.addr // LINE_BYTES
            assert (line - 1 in fetched) or (line - 2 in fetched and depth == 2), \
                f"prefetch of 0x{request.addr:08x} at depth {depth}"
        if depth == 0:
            assert not prefetch and len(demand) == lines
        else:
            assert len(demand) <= 1, f"{len(demand)} demand misses at depth {depth}"
            assert lines - 1 <= len(prefetch) <= lines + depth
            assert len({r.addr for r in prefetch}) == len(prefetch), "line prefetched twice"
        cocotb.log.info("depth %d: %d demand, %d prefetch", depth, len(demand), len(prefetch))

    # a line written while its prefetch is still filling counts as absent, so the next
    # fetch prefetches it again
    dut.pf_depth.value = 1
    env.first_delay = (60, 60)
    line = CS2 + 0x1800
    await read(env, master, line, 7, 3, INCR, arid=1)
    env.invalidate(line + LINE_BYTES, 8)
    await ClockCycles(dut.clk, 4)
    since = env.now
    await read(env, master, line, 7, 3, INCR, arid=1)
    await ClockCycles(dut.clk, 10)
    assert [r.addr for r in env.prefetch_requests(since)] == [line + LINE_BYTES]
    await ClockCycles(dut.clk, 200)
    env.first_delay = (8, 12)

    # a queue with fewer than two free entries takes no prefetch
    dut.pf_depth.value = 2
    env.free = [8, 1]
    since = env.now
    await code_fetch(env, master, CS2 + 0x1000, 4, 30)
    assert not env.prefetch_requests(since)
    assert len(env.demand_requests(since)) == 4
    env.free = [1, 2]
    since = env.now
    await code_fetch(env, master, CS2 + 0x1400, 4, 30)
    assert env.prefetch_requests(since)
    env.free = [8, 8]

    # a prefetch off the end of a chip select is dropped and its line freed
    dut.pf_depth.value = 1
    since = env.now
    await read(env, master, CS1 - LINE_BYTES, 7, 3, INCR, arid=2)
    await ClockCycles(dut.clk, 30)
    dropped = [r for r in env.requests if r.time >= since and r.dropped]
    assert dropped and dropped[0].addr == CS1
    since = env.now
    record = await read(env, master, CS1, 7, 3, INCR, arid=2)
    assert max(record["resps"]) == OKAY
    assert [r.addr for r in env.demand_requests(since)] == [CS1]

    # a demand read of a line whose prefetch still waits for the decoder holds
    # until the decoder drops that prefetch, then misses
    env.invalidate(CS1, LINE_BYTES)
    await ClockCycles(dut.clk, 4)
    env.hold_prefetch = True
    since = env.now
    await read(env, master, CS1 - LINE_BYTES, 7, 3, INCR, arid=2)
    event = issue(master, CS1 + 0x20, 3, 3, INCR, arid=2)
    await ClockCycles(dut.clk, 40)
    assert not env.demand_requests(since), "demand read passed a waiting prefetch"
    env.hold_prefetch = False
    await event.wait()
    await settle(env, master)
    assert [r.addr for r in env.demand_requests(since)] == [CS1 + 0x20]
    assert [r.dropped for r in env.prefetch_requests(since)] == [True]

    # closing stops prefetch and AR acceptance, reopening resumes both
    dut.pf_depth.value = 2
    dut.pm_close.value = 1
    env.closed = True
    since = env.now
    event = issue(master, CS0 + 0x1400, 7, arid=4)
    await ClockCycles(dut.clk, 50)
    assert not any(r["time"] >= since for r in env.ar_log), "AR accepted while closed"
    dut.pm_close.value = 0
    env.closed = False
    await event.wait()
    await settle(env, master)

    # closing in the cycle of a hit that starts a prefetch, or in the cycle after it, lets
    # no prefetch through; the same hit without the close is the control
    for index, delay in enumerate((None, 0, 1)):
        line = CS0 + 0x1800 + index * 0x100
        dut.pf_depth.value = 0
        await read(env, master, line, 7, 3, INCR, arid=4)
        dut.pf_depth.value = 2
        since = env.now
        issue(master, line, 7, 3, INCR, arid=4)
        while True:
            await RisingEdge(dut.clk)
            if int(dut.x_arvalid.value) and int(dut.x_arready.value):
                break
        # the hit binds its line two edges after the AR is taken, and a close
        # driven `delay` cycles later is seen at that edge or the next
        if delay is not None:
            await ClockCycles(dut.clk, 1 + delay)
            await FallingEdge(dut.clk)
            dut.pm_close.value = 1
            env.closed = True
        await ClockCycles(dut.clk, 60)
        dut.pm_close.value = 0
        env.closed = False
        await settle(env, master)
        # a closed decoder would drop a late prefetch, but none may even be requested
        requested = env.prefetch_requests(since)
        assert bool(requested) == (delay is None), f"{len(requested)} prefetches, close {delay}"
    env.check()


# INVALIDATION RACES

@cocotb.test(timeout_time=2, timeout_unit="ms")
async def invalidation_races(dut):
    """System writes against valid, filling, prefetched and draining lines."""
    env, master = await start(dut, 4)
    env.ready_prob = 1.0
    dut.pf_depth.value = 0

    # read accepted one cycle after the write chunk entered its queue
    for offset in (0x000, 0x200, 0x5C0):
        line = CS0 + offset
        await read(env, master, line, 7, 3, INCR, arid=1)
        marks = {}

        def on_write(edge, line=line):
            marks["write"] = edge
            issue(master, line + 8, 3, 3, INCR, arid=2)

        env.invalidate(line + 8, 16, callback=on_write)
        await settle(env, master)
        record = env.ar_log[-1]
        gap = record["time"] - marks["write"]
        assert 1 <= gap <= 2, f"AR {gap} cycles after the write"
        assert max(record["resps"]) == OKAY

    # write while the fill of that line is outstanding
    env.first_delay = (30, 30)
    line = CS2 + 0x340
    since = env.now
    event = issue(master, line, 7, 3, INCR, arid=3)
    for _ in range(200):
        await RisingEdge(dut.clk)
        if env.demand_requests(since):
            break
    await ClockCycles(dut.clk, 3)
    env.invalidate(line, 64)
    await event.wait()
    await settle(env, master)
    env.first_delay = (2, 12)
    since = env.now
    record = await read(env, master, line, 7, 3, INCR, arid=3)
    assert env.demand_requests(since), "stale line was hit after the write"
    assert max(record["resps"]) == OKAY

    # prefetch racing a write to the prefetched line
    dut.pf_depth.value = 1
    env.first_delay = (25, 25)
    line = CS0 + 0x800
    since = env.now
    await read(env, master, line, 7, 3, INCR, arid=4)
    prefetch = env.prefetch_requests(since)
    assert prefetch and prefetch[0].addr == line + LINE_BYTES
    env.invalidate(line + LINE_BYTES + 0x10, 0x20)
    await ClockCycles(dut.clk, 2)
    env.first_delay = (2, 12)
    record = await read(env, master, line + LINE_BYTES, 7, 3, INCR, arid=4)
    assert max(record["resps"]) == OKAY
    dut.pf_depth.value = 0

    # write under RREADY backpressure, while the line is being read out
    line = CS2 + 0x600
    await read(env, master, line, 15, 3, INCR, arid=5)
    master.r_channel.set_pause_generator(
        itertools.chain([True] * 12, [False, True, True] * 40, itertools.repeat(False)))
    event = issue(master, line, 15, 3, INCR, arid=5)
    for _ in range(200):
        await RisingEdge(dut.clk)
        if env.r_log and env.r_log[-1][2] == line:
            break
    env.invalidate(line, 128)
    # other traffic pushes for victims while the stale lines drain
    others = [issue(master, CS0 + 0x1000 + k * LINE_BYTES, 7, 3, INCR, arid=6) for k in range(3)]
    await event.wait()
    for other in others:
        await other.wait()
    unpause(master)
    await settle(env, master)
    since = env.now
    record = await read(env, master, line, 15, 3, INCR, arid=5)
    assert max(record["resps"]) == OKAY
    # the line under read-out went stale; the second line was fetched again by
    # the draining burst itself, after the write, so it may hit
    refetched = {r.addr // LINE_BYTES for r in env.demand_requests(since)}
    assert line // LINE_BYTES in refetched, "stale line was hit after the write"

    # a freed stale line is reused as a fresh line and hit again
    await settle(env, master)
    await ClockCycles(dut.clk, 20)
    for k in range(8):
        await read(env, master, CS2 + 0x1000 + k * LINE_BYTES, 7, 3, INCR, arid=7)
    env.invalidate(CS2 + 0x1000 + 3 * LINE_BYTES, 8)
    await ClockCycles(dut.clk, 4)
    for _ in range(2):
        await read(env, master, CS0 + 0x1F00, 7, 3, INCR, arid=7)
    hits = [r for r in env.requests if r.addr == CS0 + 0x1F00]
    assert len(hits) == 1, f"{len(hits)} fills of a line read twice"
    env.check()


@cocotb.test(timeout_time=1, timeout_unit="ms")
async def wrap_revisit(dut):
    """A wrap that comes back to its first line after a write reads that line as bound."""
    env, master = await start(dut, 13)
    env.ready_prob = 1.0
    base = CS0 + 0x400
    addr = base + 0x20

    # old data in both lines, then the wrap under full backpressure
    old = bytes(env.rng.randrange(256) for _ in range(128))
    env.invalidate(base, 128, data=old)
    await ClockCycles(dut.clk, 4)
    master.r_channel.set_pause_generator(itertools.repeat(True))
    event = issue(master, addr, 15, 3, WRAP, arid=2)
    await wait_for(dut, lambda: int(dut.x_rvalid.value), 500, "first R beat")

    # new data for the whole container while the first line is held
    new = bytes(value ^ 0xFF for value in old)
    env.invalidate(base, 128, data=new)
    await ClockCycles(dut.clk, 300)
    unpause(master)
    await event.wait()
    await settle(env, master)

    env.check()
    record = env.ar_log[-1]
    assert record["burst"] == WRAP and max(record["resps"]) == OKAY
    # one fill of the first line, bound again on the way back
    fills = [r.addr // LINE_BYTES for r in env.demand_requests(record["time"])]
    assert fills.count(base // LINE_BYTES) == 1, [hex(r * LINE_BYTES) for r in fills]


@cocotb.test(timeout_time=1, timeout_unit="ms")
async def victim_under_readout(dut):
    """With every other line filling, the line being read out is never the victim."""
    env, master = await start(dut, 9)
    env.ready_prob = 1.0
    line = CS0 + 0xE00
    await read(env, master, line, 7, 3, INCR, arid=1)
    # a one-beat read on each channel, each with two prefetches, leaves six lines
    # waiting for the rest of their words and one line free
    dut.pf_depth.value = 2
    env.first_delay = (2, 2)
    env.stall_after_first = 400
    await read(env, master, CS2 + 0x100, 0, 3, INCR, arid=2)
    await ClockCycles(dut.clk, 10)
    await read(env, master, CS0 + 0x400, 0, 3, INCR, arid=2)
    await ClockCycles(dut.clk, 10)
    since = env.now
    master.r_channel.set_pause_generator(
        itertools.chain([True] * 60, itertools.repeat(False)))
    await read(env, master, line, 7, 3, INCR, arid=3)
    unpause(master)
    taken = [r.addr for r in env.prefetch_requests(since) if r.time < since + 300]
    assert taken == [line + LINE_BYTES], [hex(a) for a in taken]
    env.stall_after_first = 0
    await ClockCycles(dut.clk, 1500)
    await read(env, master, line, 7, 3, INCR, arid=3)
    env.check()


# ERROR WORDS

@cocotb.test(timeout_time=1, timeout_unit="ms")
async def error_words(dut):
    """An error word gives SLVERR on its beats only, and the line is fetched again."""
    env, master = await start(dut, 5)
    env.ready_prob = 1.0
    env.error_prob = 1.0
    for line, first in ((CS0 + 0xA00, 0), (CS2 + 0x1C0, 5), (CS0 + 0xB40, 3)):
        since = env.now
        record = await read(env, master, line + first * 8, 7, 3, WRAP, arid=8)
        fill = [r for r in env.requests if r.time >= since][0]
        bad_words = set()
        for word_addr, times in env.error_words.items():
            if any(t >= since for t in times) and word_addr // LINE_BYTES == line // LINE_BYTES:
                bad_words.add((word_addr % LINE_BYTES) // 8)
        assert bad_words, "no error word was sent"
        expected = [SLVERR if (first + k) % 8 in bad_words else OKAY for k in range(8)]
        assert record["resps"] == expected, f"{record['resps']} for error words {bad_words}"
        assert fill.addr == line + first * 8
        env.error_prob = 0.0
        since = env.now
        record = await read(env, master, line, 7, 3, INCR, arid=8)
        assert record["resps"] == [OKAY] * 8
        assert env.demand_requests(since), "a line with an error word was hit again"
        env.error_prob = 1.0
    env.check()


@cocotb.test(timeout_time=1, timeout_unit="ms")
async def refused_fills(dut):
    """Fills refused at enqueue end the read's beats with SLVERR, and the lines are fetched again."""
    env, master = await start(dut, 17)
    env.ready_prob = 1.0

    # A commit holds channel 0 while a read of four lines of CS 0 waits for its fills
    env.held_channels = {0}
    base = CS0 + 0x400
    done = issue(master, base, 31)
    await ClockCycles(dut.clk, 40)
    assert not env.demand_requests(), "a fill left while its channel was held"

    # The switch ends with CS 0 no longer usable: every fill is refused
    env.refused_cs = {0}
    env.held_channels = set()
    await settle(env, master)
    await done.wait()
    record = env.ar_log[-1]
    assert record["resps"] == [SLVERR] * 32, record["resps"]
    fills = env.demand_requests()
    assert len(fills) == 4 and all(r.dropped for r in fills), [(hex(r.addr), r.dropped) for r in fills]

    # Usable again: the same lines are fetched, not hit
    env.refused_cs = set()
    since = env.now
    record = await read(env, master, base, 31)
    assert record["resps"] == [OKAY] * 32, record["resps"]
    assert len(env.demand_requests(since)) == 4, "a refused line was hit"
    env.check()


# MISSES OF QUEUED BURSTS

@cocotb.test(timeout_time=1, timeout_unit="ms")
async def lookahead_fills(dut):
    """Misses of queued bursts overlap, and a write to a line fetched ahead is seen."""
    env, master = await start(dut, 11)
    env.ready_prob = 1.0
    env.first_delay = (40, 40)
    since = env.now
    addrs = [CS2 + 0x200 + k * 0x100 + 8 * k for k in range(4)]
    for k, addr in enumerate(addrs):
        issue(master, addr, 3, 3, INCR, arid=k)
    await settle(env, master)
    demand = env.demand_requests(since)
    assert [r.addr for r in demand] == addrs
    first_beat = min(r["first"] for r in env.ar_log[-4:])
    assert demand[-1].time < first_beat, "fills of queued bursts waited for earlier data"

    # a line fetched ahead is written while its burst waits behind a slow one
    env.first_delay = (2, 4)
    env.channel_delay = {0: (60, 60)}
    slow = CS0 + 0x600
    line = CS2 + 0x900
    since = env.now
    issue(master, slow, 7, 3, INCR, arid=1)
    issue(master, line, 7, 3, INCR, arid=2)
    for _ in range(40):
        await RisingEdge(dut.clk)
        fetched = [r for r in env.demand_requests(since) if r.addr == line]
        if fetched and fetched[0].time + 20 < env.now:
            break
    assert fetched, "no fill ahead of the burst"
    env.invalidate(line + 0x10, 0x20)
    await ClockCycles(dut.clk, 2)
    issue(master, line + 0x10, 3, 3, INCR, arid=3)
    await settle(env, master)
    refills = [r for r in env.demand_requests(since) if r.addr // LINE_BYTES == line // LINE_BYTES]
    assert len(refills) == 2, f"{len(refills)} fills of the written line"
    env.channel_delay = {}
    env.check()


# COMMIT FLUSH

# CS0 moves from 0x1000_1000 (4 KB) to 0x1000_0000 (8 KB) and back. In the small map
# 0x1000_0xxx belongs to CS1, in the large one CS0 covers it, because the lowest CS wins.
MAP_SMALL = [
    Region(0x1000_1000, 0x1000, 0, True),
    Region(0x1000_0000, 0x2000, 1, True),
    Region(CS2, 0x2000, 2, True),
    Region(CS3, 0x1000, 3, False),
]
MAP_LARGE = [
    Region(0x1000_0000, 0x2000, 0, True),
    Region(0x1000_0000, 0x2000, 1, True),
    Region(CS2, 0x2000, 2, True),
    Region(CS3, 0x1000, 3, False),
]
LOW = 0x1000_0000
HIGH = 0x1000_1000
LINE_FREE, LINE_ALLOC, LINE_FILL, LINE_VALID = range(4)


async def wait_for(dut, condition, limit, what):
    for _ in range(limit):
        await RisingEdge(dut.clk)
        if condition():
            return
    raise AssertionError(f"{what} not seen within {limit} cycles")


async def refetched(env, master, addrs):
    """Read each line again; every one must miss."""
    for addr in addrs:
        since = env.now
        record = await read(env, master, addr, 7, 3, INCR, arid=12)
        assert max(record["resps"]) == OKAY
        assert [r.addr for r in env.demand_requests(since)] == [addr], \
            f"line 0x{addr:08x} was hit after the flush"


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def commit_flush(dut):
    """A flush makes valid, filling and read-out lines stale, and old bursts allocate stale."""
    env, master = await start(dut, 12, regions=MAP_SMALL)
    env.ready_prob = 1.0
    buf = dut.u_buf

    # valid lines on both channels, and two lines for a burst to be read out
    warm = [HIGH + 0x040, HIGH + 0x080, LOW + 0x040, CS2 + 0x100]
    for addr in warm + [CS2 + 0x200]:
        await read(env, master, addr, 15 if addr == CS2 + 0x200 else 7, 3, INCR, arid=1)

    # CS0 moves with no read of the old or new region in flight. The flush comes while
    # a CS2 burst is read out under backpressure and another CS2 line is still filling.
    env.held_channels = {0}
    env.channel_delay = {1: (60, 60)}
    master.r_channel.set_pause_generator(
        itertools.chain([True] * 60, itertools.repeat(False)))
    issue(master, CS2 + 0x200, 15, 3, INCR, arid=2)
    await wait_for(dut, lambda: int(dut.x_rvalid.value), 100, "first beat")
    issue(master, CS2 + 0x300, 7, 3, INCR, arid=3)
    await wait_for(dut, lambda: env.demand_requests(env.ar_log[-1]["time"]), 100, "CS2 fill")
    await ClockCycles(dut.clk, 6)
    flush = await env.commit(MAP_LARGE, channel=0, drain=0)
    states = env.flush_snapshots[-1]
    assert {LINE_VALID, LINE_FILL} <= set(states["state"]), states
    assert states["reader"], "no line was being read out at the flush"
    await ClockCycles(dut.clk, 1)
    for index in range(8):
        if int(buf.line_state_q[index].value) != LINE_FREE:
            assert int(buf.line_stale_q.value) >> index & 1, f"line {index} not stale"
    unpause(master)
    await settle(env, master)
    env.channel_delay = {}
    # every line present at the flush misses; the model holds later reads to the new map
    assert all(r["time"] < flush for r in env.ar_log)
    await refetched(env, master, warm + [CS2 + 0x200, CS2 + 0x240, CS2 + 0x300])

    # A reader waits on a slow fill across the flush, and reads of the moved region are
    # queued behind it with their fills held by the commit. Firmware must not commit
    # with such reads in flight, but if it does, the lines they allocate after the
    # flush start stale.
    dut.pf_depth.value = 1
    env.channel_delay = {1: (80, 80)}
    env.held_channels = {0}
    issue(master, CS2 + 0x600, 7, 3, INCR, arid=5)
    await wait_for(dut, lambda: int(buf.line_reader_q.value) != 0, 100, "bound reader")
    queued = [LOW + 0x500, LOW + 0x540, HIGH + 0x700]
    for addr in queued:
        issue(master, addr, 3, 3, INCR, arid=6)
    await wait_for(dut, lambda: env.outstanding == 4, 100, "four outstanding")
    await ClockCycles(dut.clk, 4)
    waiting = len(env.ar_log)
    await env.commit(MAP_SMALL, channel=0, drain=0)
    states = env.flush_snapshots[-1]
    assert {LINE_ALLOC, LINE_FILL} <= set(states["state"]) and states["reader"], states
    await settle(env, master)
    env.channel_delay = {}
    dut.pf_depth.value = 0
    assert all(r["done"] is not None for r in env.ar_log[:waiting])
    assert all(max(r["resps"]) == OKAY for r in env.ar_log[:waiting])
    # under the small map these lines belong to CS1 again, so the lines the queued
    # bursts filled from CS0 must never be hit
    await refetched(env, master, [LOW + 0x500, LOW + 0x540, CS2 + 0x600])

    # every stale line was freed, and nothing is left filling
    await ClockCycles(dut.clk, 20)
    for index in range(8):
        state = int(buf.line_state_q[index].value)
        stale = int(buf.line_stale_q.value) >> index & 1
        assert state in (LINE_FREE, LINE_VALID), f"line {index} in state {state}"
        assert state == LINE_FREE or not stale, f"stale line {index} was never freed"
    assert len(env.flush_edges) == 2
    env.check()


# OUTSTANDING READS

@cocotb.test(timeout_time=1, timeout_unit="ms")
async def four_outstanding(dut):
    """Eight reads at once: four accepted, answered in AR order."""
    env, master = await start(dut, 6)
    env.first_delay = (40, 60)
    events = []
    for k in range(8):
        addr = (CS0 if k % 2 else CS2) + 0x300 + k * 0x80
        events.append(issue(master, addr, 3 + k, 3, INCR, arid=(7 * k) % 16))
    for event in events:
        await event.wait()
    await settle(env, master)
    assert env.max_outstanding == 4, f"at most {env.max_outstanding} outstanding"
    assert len(env.ar_log) == 8
    env.check()


# RESET

@cocotb.test(timeout_time=2, timeout_unit="ms")
async def reset_in_traffic(dut):
    """Reset in mid-traffic, then an AR presented in the first cycle after reset."""
    env, master = await start(dut, 7, pf_depth=2)
    rng = env.rng
    for round_index in range(3):
        for k in range(12):
            addr = CS0 + rng.randrange(0, 0x1F00) // 8 * 8
            issue(master, addr, rng.randrange(16), 3, INCR, arid=rng.randrange(16))
        await ClockCycles(dut.clk, rng.randrange(20, 120))
        # reset lands between edges, as an asynchronous assertion does
        await Timer(1, unit="ns")
        dut.rst_n.value = 0
        env.in_reset = True
        await RisingEdge(dut.clk)
        env.reset_state()
        dut.x_arvalid.value = 0
        for _ in range(3):
            await RisingEdge(dut.clk)
            assert not int(dut.x_arready.value), "AR ready during reset"
            assert not int(dut.x_rvalid.value), "R valid during reset"
            assert not int(dut.xb_xrq_valid.value), "request during reset"
        # an AR held valid during reset is not taken
        await FallingEdge(dut.clk)
        dut.x_arid.value = 9
        dut.x_araddr.value = CS2
        dut.x_arlen.value = 0
        dut.x_arsize.value = 3
        dut.x_arburst.value = INCR
        dut.x_arvalid.value = 1
        for _ in range(2):
            await RisingEdge(dut.clk)
            assert not int(dut.x_arready.value), "AR ready during reset"
        await FallingEdge(dut.clk)
        dut.x_arvalid.value = 0
        # the master presents its AR in the first cycle after the release
        line = CS2 + 0x40 * (round_index + 1)
        issue(master, line + 0x18, 3, 3, INCR, arid=9)
        dut.rst_n.value = 1
        env.in_reset = False
        release = env.now
        ar_count = len(env.ar_log)
        for _ in range(10):
            await RisingEdge(dut.clk)
            if len(env.ar_log) > ar_count:
                break
        assert len(env.ar_log) > ar_count, "AR not taken after reset"
        accepted = env.ar_log[-1]["time"]
        assert accepted - release <= 2, f"first AR taken {accepted - release} cycles after release"
        await settle(env, master)
        record = env.ar_log[-1]
        assert record["addr"] == line + 0x18 and record["resps"] == [OKAY] * 4
    await read(env, master, CS0 + 0x80, 7, 3, INCR, arid=1)
    env.check()


# RANDOM TRAFFIC

@cocotb.test(timeout_time=8, timeout_unit="ms")
async def random_traffic(dut):
    """Mixed bursts, writes, error words and backpressure on fixed seeds."""
    env, master = await start(dut, 8, pf_depth=1)
    rng = env.rng
    env.ready_prob = 0.5
    env.error_prob = 0.05
    env.shuffle_prob = 0.2
    env.word_gap = (0, 3)
    master.r_channel.set_pause_generator(iter(lambda: rng.random() < 0.3, None))
    regions = [(CS0, 0x2000), (CS1, 0x1000), (CS2, 0x2000)]
    # a small working set so lines are reused, written and evicted often
    hot = [base + rng.randrange(0, extent // 1024) * 1024 for base, extent in regions
           for _ in range(2)]
    for step in range(800):
        # most accesses go to about eight lines, so writes meet live lines
        window = 256 if rng.random() < 0.7 else 1024
        blocks = hot[::2] if window == 256 else hot
        if step % 100 == 0:
            dut.pf_depth.value = rng.randrange(3)
            env.free = [rng.choice([1, 2, 8]), rng.choice([1, 2, 8])]
        if step % 150 == 75:
            dut.pm_close.value = 1
            env.closed = True
            await ClockCycles(dut.clk, rng.randrange(10, 60))
            dut.pm_close.value = 0
            env.closed = False
        choice = rng.random()
        if choice < 0.12:
            base = rng.choice(blocks) + rng.randrange(0, window)
            block = base - base % 512
            length = rng.randrange(1, block + 512 - base + 1)
            env.invalidate(base, min(length, 96))
        elif choice < 0.15:
            issue(master, rng.choice([UNMAPPED, CS3]) + 0x40, rng.randrange(8), 3, INCR,
                  arid=rng.randrange(16))
        else:
            size = rng.randrange(4)
            nbytes = 1 << size
            if rng.random() < 0.35:
                length = rng.choice([1, 3, 7, 15])
                span = (length + 1) * nbytes
                addr = rng.choice(blocks) + rng.randrange(0, window // span) * span
                addr += rng.randrange(length + 1) * nbytes
                issue(master, addr, length, size, WRAP, arid=rng.randrange(16))
            else:
                length = rng.choice([0, 1, 3, 7, 8, 15, 31])
                addr = rng.choice(blocks) + rng.randrange(0, max(window - (length + 2) * nbytes, 8))
                issue(master, addr, length, size, INCR, arid=rng.randrange(16))
        await ClockCycles(dut.clk, rng.randrange(0, 12))
    await settle(env, master, limit=60000)
    unpause(master)
    assert len(env.ar_log) > 650
    assert any(r.prefetch for r in env.requests)
    assert env.error_words, "no error word was injected"
    env.check()


# IDLE FOR THE POWER MANAGER

@cocotb.test(timeout_time=2, timeout_unit="ms")
async def idle_follows_reads(dut):
    """xp_idle falls after each AR and rises once the last R beat and every line fill are done."""
    env, master = await start(dut, 14)
    env.ready_prob = 1.0
    env.first_delay = (20, 20)
    env.word_gap = (0, 0)
    dut.cfg_gate_hold.value = 0
    await ClockCycles(dut.clk, 4)
    assert env.idle_log[-1][1] == 1, "port not idle after reset"

    # a miss, then the same line as a hit
    for hit in (False, True):
        before = len(env.requests)
        mark = len(env.idle_log)
        record = await read(env, master, CS0 + 0x100, 7, 3, INCR, arid=1)
        rise = record["done"] + 1
        if hit:
            assert len(env.requests) == before, "second read missed"
        else:
            rise = max(rise, env.activity.fill_end + 2)
        assert env.idle_log[mark:] == [(record["time"] + 1, 0), (rise, 1)], env.idle_log[mark:]

    # one beat of a miss: the rest of its line still arrives after the last beat
    env.word_gap = (8, 8)
    mark = len(env.idle_log)
    record = await read(env, master, CS2 + 0x200, 0, 3, INCR, arid=2)
    await ClockCycles(dut.clk, 100)
    end = env.activity.fill_end
    assert end > record["done"], "line complete before its first beat was read"
    assert env.idle_log[mark:] == [(record["time"] + 1, 0), (end + 2, 1)], env.idle_log[mark:]

    # a prefetch held by the decoder keeps the port busy until the close drops it
    env.word_gap = (0, 0)
    dut.cfg_gate_hold.value = 3
    dut.pf_depth.value = 1
    env.hold_prefetch = True
    mark = len(env.idle_log)
    record = await read(env, master, CS2 + 0x400, 7, 3, INCR, arid=3)
    await ClockCycles(dut.clk, 40)
    assert int(dut.xb_xrq_valid.value) and int(dut.xb_xrq_prefetch.value), "no prefetch waiting"
    assert env.idle_log[mark:] == [(record["time"] + 1, 0)], "idle with a prefetch waiting"
    await FallingEdge(dut.clk)
    dut.pm_close.value = 1
    env.closed = True
    env.hold_prefetch = False
    await ClockCycles(dut.clk, 20)
    dropped = env.prefetch_requests()[-1]
    assert dropped.dropped and dropped.addr == CS2 + 0x440
    assert env.idle_log[mark:] == [(record["time"] + 1, 0), (dropped.time + 1, 1)], \
        env.idle_log[mark:]
    dut.pm_close.value = 0
    env.closed = False
    dut.pf_depth.value = 0

    # overlapping reads on both channels under backpressure, every edge against the model
    env.ready_prob = 0.6
    env.first_delay = (2, 12)
    env.word_gap = (0, 3)
    dut.cfg_gate_hold.value = 16
    master.r_channel.set_pause_generator(iter(lambda: env.rng.random() < 0.3, None))
    mark = len(env.idle_log)
    for step in range(40):
        base = CS0 if step % 2 else CS2
        issue(master, base + env.rng.randrange(0, 0x1F00) // 8 * 8, env.rng.randrange(8), 3,
              INCR, arid=env.rng.randrange(16))
        await ClockCycles(dut.clk, env.rng.choice((0, 1, 30, 120)))
    await settle(env, master)
    unpause(master)
    await ClockCycles(dut.clk, 40)
    rises = [edge for edge, value in env.idle_log[mark:] if value]
    assert len(rises) >= 3, f"idle rose {len(rises)} times"
    assert env.idle_misses == 0
    env.check()


@cocotb.test(timeout_time=1, timeout_unit="ms")
async def prefetch_two_ahead(dut):
    """One demand read at depth 2 prefetches the next two lines, in address order."""
    env, master = await start(dut, 12, pf_depth=2)
    line = CS2 + 0x1C00
    since = env.now
    await read(env, master, line, 7, 3, INCR, arid=1)
    await ClockCycles(dut.clk, 200)
    assert [r.addr for r in env.prefetch_requests(since)] == [line + LINE_BYTES, line + 2 * LINE_BYTES]
