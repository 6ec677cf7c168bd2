import cocotb
from cocotb.triggers import ReadOnly, RisingEdge
from cocotbext.axi.axi_channels import AxiWTransaction

from sys_port_env import UNMAPPED, SysPortEnv
from sys_port_model import BURST_FIXED, BURST_INCR, BURST_WRAP, Burst, OKAY

# Device windows used by the directed tests, one per channel
CH_BASE = (0x00000, 0x10000)
# Every length at full width; narrow sizes take every length to 64 and a spread above
FULL_LENGTHS = list(range(1, 257))
NARROW_LENGTHS = list(range(1, 65)) + [65, 96, 127, 128, 129, 191, 200, 255, 256]


async def wait_done(env, entries, limit=50000):
    for _ in range(limit):
        if all(e.done.is_set() for e in entries):
            env.check()
            return
        await RisingEdge(env.dut.clk)
        env.check()
    env.fail("transactions did not complete")
    env.check()


async def start(dut, seed, busy=0.0):
    env = SysPortEnv(dut, seed)
    env.set_backpressure(busy)
    await env.reset()
    await env.cycles(2)
    return env


def fits(addr, beats, size):
    first = addr & ~((1 << size) - 1)
    return (first % 4096) + beats * (1 << size) <= 4096


@cocotb.test(timeout_time=3000, timeout_unit="us")
async def incr_every_size_and_length(dut):
    """INCR writes and reads of every size over a spread of lengths, unaligned starts."""
    env = await start(dut, 11)
    rng = env.rng
    for size in range(4):
        addr = {0: CH_BASE[0] + 0x40, 1: CH_BASE[1] + 0x40}
        reads = []
        for n, beats in enumerate(FULL_LENGTHS if size == 3 else NARROW_LENGTHS):
            ch = n % 2
            span = beats << size
            if not fits(addr[ch] + 7, beats, size):
                addr[ch] = (addr[ch] + 0xFFF) & ~0xFFF
            if addr[ch] + span + 8 > CH_BASE[ch] + 0x10000:
                addr[ch] = CH_BASE[ch] + 0x40
            start_addr = addr[ch] + rng.randrange(8)
            ident = rng.randrange(8)
            env.send_write(env.make_write(ident, start_addr, beats - 1, size, BURST_INCR))
            reads.append(Burst(ident, start_addr, beats - 1, size, BURST_INCR))
            addr[ch] += span + 8
            if len(reads) == 32:
                await env.quiesce()
                for burst in reads:
                    env.send_read(burst)
                await env.quiesce()
                reads = []
        await env.quiesce()
        for burst in reads:
            env.send_read(burst)
        await env.quiesce()


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def wrap_every_size_length_and_start(dut):
    """WRAP bursts of every size and length from every beat of the container."""
    env = await start(dut, 12)
    rng = env.rng
    base = 0x2000
    for size in range(4):
        for beats in (2, 4, 8, 16):
            container = beats << size
            for first in range(beats):
                ch = rng.randrange(2)
                cbase = CH_BASE[ch] + base
                addr = cbase + first * (1 << size)
                ident = rng.randrange(8)
                wb = env.make_write(ident, addr, beats - 1, size, BURST_WRAP)
                env.send_write(wb)
                await env.quiesce()
                env.send_read(Burst(ident, addr, beats - 1, size, BURST_WRAP))
                # The whole container once more as INCR, to see every byte landed
                env.send_read(Burst(ident, cbase, container // 8 - 1 if container >= 8 else 0,
                                    3 if container >= 8 else size, BURST_INCR))
                await env.quiesce()
                base = (base + 0x80) & 0xFFF


@cocotb.test(timeout_time=1000, timeout_unit="us")
async def local_errors(dut):
    """FIXED, unmapped, refused select and bad bursts answer locally; read timeouts give SLVERR."""
    env = await start(dut, 13)
    cases = [
        (0x00100, 3, 3, BURST_FIXED),  # FIXED
        (UNMAPPED + 0x40, 3, 3, BURST_INCR),  # DECERR
        (UNMAPPED, 1, 2, BURST_FIXED),  # DECERR wins over FIXED
        (0x20040, 7, 3, BURST_INCR),  # select refused
        (0x00200, 2, 3, BURST_WRAP),  # WRAP of three beats
        (0x00204, 3, 3, BURST_WRAP),  # unaligned WRAP
        (0x00FF8, 1, 3, BURST_INCR),  # crosses 4 KB
        (0x00300, 0, 3, 3),  # reserved burst type
    ]
    for n, (addr, length, size, burst) in enumerate(cases):
        ident = n % 8
        entry = env.send_write(env.make_write(ident, addr, length, size, burst))
        rentry = env.send_read(Burst(ident, addr, length, size, burst))
        await wait_done(env, [entry, rentry])
        assert entry.resp != OKAY and rentry.resp != OKAY
    # A device read whose words carry the error flag
    env.send_write(env.make_write(1, 0x21100, 15, 3, BURST_INCR))
    await env.quiesce()
    env.send_read(Burst(1, 0x21100, 15, 3, BURST_INCR))
    env.send_read(Burst(2, 0x21204, 7, 2, BURST_INCR))
    await env.quiesce()
    # Errors mixed with good traffic on the same and other IDs
    for n in range(24):
        ident = n % 3
        addr = [0x00400 + 16 * n, UNMAPPED, 0x10400 + 16 * n, 0x20000][n % 4]
        burst = BURST_FIXED if n % 7 == 3 else BURST_INCR
        env.send_write(env.make_write(ident, addr, 1, 3, burst))
        env.send_read(Burst(ident + 4, addr + 0x800, 1, 3, burst))
    await env.quiesce()


@cocotb.test(timeout_time=1000, timeout_unit="us")
async def same_id_order(dut):
    """Same-ID transactions wait for the other channel and for local errors."""
    env = await start(dut, 14)

    # Read on channel 0 held in the read buffer; the same ID on channel 1 must wait
    env.rb_hold = True
    first = env.send_read(Burst(1, 0x01000, 3, 3, BURST_INCR))
    second = env.send_read(Burst(1, 0x11000, 3, 3, BURST_INCR))
    await env.cycles(60)
    assert len(env.rrq_log) == 1, f"second read requested early: {env.rrq_log}"
    env.rb_hold = False
    await wait_done(env, [first, second])

    # Device read then a local error on the same ID
    env.rb_hold = True
    first = env.send_read(Burst(3, 0x01100, 7, 3, BURST_INCR))
    second = env.send_read(Burst(3, UNMAPPED, 3, 3, BURST_INCR))
    await env.cycles(60)
    assert not first.done.is_set() and not second.done.is_set()
    env.rb_hold = False
    await wait_done(env, [first, second])

    # Local error then a device read on the same ID, R held back
    env.r.pause = True
    env.r.clear_pause_generator()
    first = env.send_read(Burst(4, UNMAPPED, 7, 3, BURST_INCR))
    second = env.send_read(Burst(4, 0x01200, 1, 3, BURST_INCR))
    other = env.send_read(Burst(5, 0x11200, 1, 3, BURST_INCR))
    await env.cycles(60)
    early = [x for x in env.rrq_log if x[1] == 4]
    env.r.pause = False
    await wait_done(env, [first, second, other])
    assert not early, "device read passed a local error of its ID"

    # Writes: the same ID on the other channel waits for B
    env.b.pause = True
    w1 = env.send_write(env.make_write(5, 0x01300, 3, 3, BURST_INCR))
    w2 = env.send_write(env.make_write(5, 0x11300, 3, 3, BURST_INCR))
    await env.cycles(60)
    assert len([x for x in env.wrq_log if x[1] == 5]) == 1, "second write requested before B"
    env.b.pause = False
    await wait_done(env, [w1, w2])

    # Refused write then a device write on the same ID, and the reverse
    env.b.pause = True
    w1 = env.send_write(env.make_write(6, UNMAPPED, 3, 3, BURST_INCR))
    w2 = env.send_write(env.make_write(6, 0x01400, 3, 3, BURST_INCR))
    w3 = env.send_write(env.make_write(7, 0x11400, 3, 3, BURST_INCR))
    w4 = env.send_write(env.make_write(7, 0x00400, 0, 3, BURST_FIXED))
    await env.cycles(60)
    assert not [x for x in env.wrq_log if x[1] == 6], "device write passed a refused write"
    env.b.pause = False
    await wait_done(env, [w1, w2, w3, w4])

    # Interleaved IDs over both channels and errors, random backpressure
    env.set_backpressure(0.3)
    env.p_rb_fill = 0.5
    rng = env.rng
    for n in range(120):
        ident = rng.randrange(3)
        addr = rng.choice([0x02000, 0x12000, UNMAPPED, 0x20100]) + 8 * rng.randrange(64)
        if rng.random() < 0.5:
            env.send_read(Burst(ident, addr, rng.randrange(4), 3, BURST_INCR))
        else:
            env.send_write(env.make_write(ident, addr + 0x800, rng.randrange(4), 3, BURST_INCR))
    await env.quiesce()


@cocotb.test(timeout_time=1000, timeout_unit="us")
async def held_write_keeps_buffer_order(dut):
    """A write held for same-ID order on the other channel holds every later write of its channel."""
    env = await start(dut, 21)

    async def held_case(first_addr, held, later, other=None):
        env.b.pause = True
        log_mark = len(env.wrq_log)
        first = env.send_write(env.make_write(0, first_addr, 0, 3, BURST_INCR))
        for _ in range(200):
            if len(env.wrq_log) > log_mark:
                break
            await env.cycles(1)
        assert not first.done.is_set(), "B of the first write was taken with BREADY low"
        path = env.table.lookup(held[1]).cs >> 1
        log_mark = len(env.wrq_log)
        push_mark = len(env.push_log)
        bursts = [env.make_write(*held, BURST_INCR), env.make_write(*later, BURST_INCR)]
        if other is not None:
            bursts.append(env.make_write(*other, BURST_INCR))
        writes = [env.send_write(wb) for wb in bursts]
        await env.cycles(120)

        def on_path(entries):
            return [x for x in entries if env.table.lookup(x[2]).cs >> 1 == path]

        requested = on_path(env.wrq_log[log_mark:])
        pushed = [x for x in env.push_log[push_mark:] if x[1] == path]
        dut._log.info("held write: %d words pushed on channel %d, %d requests", len(pushed), path,
                      len(requested))
        # The held write's chunk waits for B, and a later chunk of its channel waits behind it
        assert not requested, f"channel {path} requested {requested} while ID 0 was held"
        env.b.pause = False
        await wait_done(env, [first] + writes)
        order = [x[2] for x in on_path(env.wrq_log[log_mark:])]
        expect = [c[0] for c in bursts[0].chunks()] + [c[0] for c in bursts[1].chunks()]
        assert order[:len(expect)] == expect, f"channel {path} requests {order}, expected {expect}"
        await env.quiesce()
        # Each write must be where it was sent, not where the other one was
        for ident, addr, length, size in (held, later):
            env.send_read(Burst(ident + 4, addr, length, size, BURST_INCR))
        await env.quiesce()

    # ID 0 owes B on channel 1; ID 0 and then ID 1 write 64 bytes each to channel 0
    await held_case(0x10040, (0, 0x00000, 7, 3), (1, 0x00800, 7, 3))
    # The same from channel 0 to channel 1, narrow and unaligned, with a write of a third ID after
    await held_case(0x00040, (0, 0x11003, 30, 1), (2, 0x11805, 12, 2), (3, 0x01100, 3, 3))
    # A held write of several chunks, and the later write on the same 512-byte chunk
    await held_case(0x10100, (0, 0x02010, 200, 3), (1, 0x02008, 0, 3))

    # Random same-ID writes across both channels with BREADY and buffer backpressure
    env.set_backpressure(0.4)
    env.p_wrq_ready = 0.5
    env.p_wb_ready = 0.6
    rng = env.rng
    for _ in range(150):
        ident = rng.randrange(2)
        ch = rng.randrange(2)
        size = rng.randrange(4)
        beats = rng.choice((1, 2, 8, rng.randrange(1, 40)))
        addr = CH_BASE[ch] + 0x4000 + rng.randrange(0x800 - (beats << size))
        env.send_write(env.make_write(ident, addr, beats - 1, size, BURST_INCR))
    await env.quiesce(limit=200000)
    env.set_backpressure(0.0)
    for ch in range(2):
        env.send_read(Burst(5, CH_BASE[ch] + 0x4000, 255, 3, BURST_INCR))
    await env.quiesce()


@cocotb.test(timeout_time=1000, timeout_unit="us")
async def eight_outstanding(dut):
    """Eight reads and eight writes outstanding, the ninth waits."""
    env = await start(dut, 15)
    env.rb_hold = True
    reads = [env.send_read(Burst(n % 8, CH_BASE[n % 2] + 0x3000 + 64 * n, 1, 3, BURST_INCR))
             for n in range(10)]
    await env.cycles(80)
    assert env.ar_count == 8, f"{env.ar_count} reads accepted"
    assert int(dut.s_arready.value) == 0
    env.rb_hold = False
    await wait_done(env, reads)
    assert env.ar_count == 10

    env.b.pause = True
    writes = [env.send_write(env.make_write(n % 8, CH_BASE[n % 2] + 0x3400 + 64 * n, 1, 3,
                                            BURST_INCR)) for n in range(10)]
    await env.cycles(80)
    assert env.aw_count == 8, f"{env.aw_count} writes accepted"
    assert int(dut.s_awready.value) == 0
    env.b.pause = False
    await wait_done(env, writes)
    assert env.aw_count == 10
    await env.quiesce()


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def long_unaligned_bursts(dut):
    """256-beat unaligned writes of every size, several chunks each, read back."""
    env = await start(dut, 16, busy=0.2)
    env.p_wb_ready = 0.7
    env.p_wrq_ready = 0.3
    env.p_rb_fill = 0.7
    bursts = [
        (0x04003, 3),
        (0x14005, 3),
        (0x05001, 2),
        (0x15003, 1),
        (0x06007, 0),
    ]
    for addr, size in bursts:
        env.send_write(env.make_write(2, addr, 255, size, BURST_INCR))
    await env.quiesce()
    assert len(env.wrq_log) == 4 + 4 + 2 + 2 + 1
    for addr, size in bursts:
        env.send_read(Burst(3, addr, 255, size, BURST_INCR))
    await env.quiesce()


@cocotb.test(timeout_time=1000, timeout_unit="us")
async def close_with_partial_write(dut):
    """pm_close with an accepted write still owed data: AR stays open until the data is in."""
    env = await start(dut, 17)
    wb = env.make_write(1, 0x07000, 7, 3, BURST_INCR)
    entry = env.send_write(wb, send_data=False)
    while env.aw_count == 0:
        await env.cycles(1)
    # Three of the eight beats, then the master waits for read data
    for i in range(3):
        env.w.send_nowait(wb_beat(wb, i))
    await env.cycles(10)
    dut.pm_close.value = 1
    await RisingEdge(dut.clk)
    await RisingEdge(dut.clk)
    assert int(dut.s_awready.value) == 0
    blocked_burst = env.make_write(4, 0x07100, 0, 3, BURST_INCR)
    blocked = env.send_write(blocked_burst, send_data=False)
    read = env.send_read(Burst(2, 0x17000, 3, 3, BURST_INCR))
    await wait_done(env, [read])
    assert env.aw_count == 1
    for i in range(3, wb.beats):
        env.w.send_nowait(wb_beat(wb, i))
    env.send_wdata(blocked_burst)
    await wait_done(env, [entry])
    await env.cycles(4)
    assert int(dut.s_arready.value) == 0
    late = env.send_read(Burst(3, 0x17100, 0, 3, BURST_INCR))
    await env.cycles(40)
    assert env.ar_count == 1 and env.aw_count == 1
    dut.pm_close.value = 0
    await wait_done(env, [late, blocked])
    await env.quiesce()


@cocotb.test(timeout_time=1000, timeout_unit="us")
async def full_rate(dut):
    """R and W move one beat per cycle when data and space are there, across transactions."""
    env = await start(dut, 20)
    wb = env.make_write(0, 0x0A000, 63, 3, BURST_INCR)
    env.send_write(wb)
    env.send_write(env.make_write(1, 0x1A000, 31, 3, BURST_INCR))
    await env.quiesce()
    # The first beats wait in the W slice for the AW lookup; from then on no gap
    first, last = env.w_cycles[2], env.w_cycles[-1]
    assert last - first == 93, f"94 W beats took {last - first + 1} cycles"

    env.rb_hold = True
    reads = [env.send_read(Burst(n, 0x0A000 + 0x80 * n, 15, 3, BURST_INCR)) for n in range(4)]
    reads += [env.send_read(Burst(4 + n, 0x1A000 + 0x40 * n, 7, 3, BURST_INCR)) for n in range(4)]
    await env.cycles(40)
    env.r_cycles.clear()
    env.rb_hold = False
    await wait_done(env, reads)
    first, last = env.r_cycles[0], env.r_cycles[-1]
    assert last - first == 95, f"96 R beats took {last - first + 1} cycles"
    # Single-beat reads back to back
    env.rb_hold = True
    reads = [env.send_read(Burst(n % 8, 0x0A000 + 8 * n, 0, 3, BURST_INCR)) for n in range(8)]
    await env.cycles(40)
    env.r_cycles.clear()
    env.rb_hold = False
    await wait_done(env, reads)
    assert env.r_cycles[-1] - env.r_cycles[0] == 7, f"single beats took {env.r_cycles}"
    await env.quiesce()


def wb_beat(wb, i):
    return AxiWTransaction(wdata=wb.data[i], wstrb=wb.strb[i], wlast=int(i == wb.length))


def random_burst(env, ident, window):
    rng = env.rng
    size = rng.randrange(4)
    if rng.random() < 0.3:
        beats = rng.choice((2, 4, 8, 16))
        container = beats << size
        base = window + rng.randrange(0x800 // container) * container
        return Burst(ident, base + rng.randrange(beats) * (1 << size), beats - 1, size, BURST_WRAP)
    beats = rng.choice((1, 1, 2, 3, 4, 8, 16, rng.randrange(1, 65)))
    span = beats << size
    addr = window + rng.randrange(0x800 - span - 8)
    return Burst(ident, addr, beats - 1, size, BURST_INCR)


async def random_phase(env, count, windows):
    """Writes into one half of each window and reads from the other, then swap."""
    rng = env.rng
    for half in (0, 1):
        for _ in range(count):
            window = rng.choice(windows)
            ident = rng.randrange(8)
            if rng.random() < 0.05:
                kind = rng.choice([(UNMAPPED, BURST_INCR), (window, BURST_FIXED), (0x20000, BURST_INCR)])
                burst = Burst(ident, kind[0] + 8 * rng.randrange(16), rng.randrange(4), 3, kind[1])
            else:
                burst = random_burst(env, ident, window + 0x800 * half)
            if rng.random() < 0.5:
                env.send_write(env.make_write(ident, burst.addr, burst.length, burst.size,
                                              burst.burst, stray_strobes=rng.random() < 0.1))
            else:
                read = random_burst(env, ident, window + 0x800 * (1 - half))
                env.send_read(read)
        await env.quiesce(limit=400000)


@cocotb.test(timeout_time=6000, timeout_unit="us")
async def random_backpressure(dut):
    """Random mix of bursts with backpressure on every channel and buffer."""
    env = await start(dut, 18, busy=0.3)
    env.p_rrq_ready = 0.6
    env.p_wrq_ready = 0.5
    env.p_wb_ready = 0.6
    env.p_rb_fill = 0.6
    windows = [0x08000, 0x18000, 0x22000, 0x23000]
    for _ in range(4):
        await random_phase(env, 100, windows)
    dut._log.info("%d R beats, %d B, %d cycles", env.r_beats, env.b_count, env.cycle)
    assert env.b_count + env.ar_count == 800


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def reset_in_traffic(dut):
    """Reset in the middle of traffic, then a transfer in the first cycle after it."""
    env = await start(dut, 19, busy=0.2)
    env.p_rb_fill = 0.5
    rng = env.rng
    for _ in range(40):
        ident = rng.randrange(8)
        window = rng.choice([0x09000, 0x19000])
        if rng.random() < 0.5:
            burst = random_burst(env, ident, window)
            env.send_write(env.make_write(ident, burst.addr, burst.length, burst.size, burst.burst))
        else:
            env.send_read(random_burst(env, ident, window + 0x800))
    await env.cycles(150)
    assert env.pending() > 0, "traffic finished before the reset"
    await env.reset(3)
    env.set_backpressure(0.0)
    w = env.send_write(env.make_write(1, 0x09800, 3, 3, BURST_INCR))
    r = env.send_read(Burst(2, 0x19800, 3, 3, BURST_INCR))
    # AXI lets VALID rise at the first edge after reset; the port must be ready then
    await RisingEdge(dut.clk)
    await ReadOnly()
    assert int(dut.s_awvalid.value) == 1 and int(dut.s_arvalid.value) == 1
    assert int(dut.s_awready.value) == 1 and int(dut.s_arready.value) == 1
    await wait_done(env, [w, r])
    env.send_read(Burst(3, 0x09800, 3, 3, BURST_INCR))
    await env.quiesce()
    # Reset again with the port idle, then back-to-back traffic
    await env.reset(2)
    env.set_backpressure(0.3)
    await random_phase(env, 30, [0x09000, 0x19000])


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def idle_follows_transactions(dut):
    """sp_idle falls after each AR or AW and rises after the last R beat or B, as the model says."""
    env = await start(dut, 23)
    await env.cycles(4)
    assert env.idle_log[-1][1] == 1, "port not idle after reset"

    # A read held in the read buffer
    env.rb_hold = True
    mark, hs_mark = len(env.idle_log), len(env.handshakes)
    read = env.send_read(Burst(1, 0x01000, 3, 3, BURST_INCR))
    await env.cycles(40)
    ar = env.handshake_cycles("ar", hs_mark)
    assert len(ar) == 1 and env.idle_log[mark:] == [(ar[0] + 1, 0)], env.idle_log[mark:]
    env.rb_hold = False
    await wait_done(env, [read])
    await env.cycles(4)
    rlast = env.handshake_cycles("rlast", hs_mark)
    assert env.idle_log[mark:] == [(ar[0] + 1, 0), (rlast[0] + 1, 1)], env.idle_log[mark:]

    # A write whose data comes late, then its B held
    env.b.pause = True
    mark, hs_mark = len(env.idle_log), len(env.handshakes)
    wb = env.make_write(2, 0x11000, 7, 3, BURST_INCR)
    write = env.send_write(wb, send_data=False)
    await env.cycles(30)
    aw = env.handshake_cycles("aw", hs_mark)
    assert len(aw) == 1 and env.idle_log[mark:] == [(aw[0] + 1, 0)], env.idle_log[mark:]
    env.send_wdata(wb)
    await env.cycles(60)
    assert env.handshake_cycles("wlast", hs_mark) and not write.done.is_set()
    assert env.idle_log[mark:] == [(aw[0] + 1, 0)], "idle before B"
    env.b.pause = False
    await wait_done(env, [write])
    await env.cycles(4)
    b = env.handshake_cycles("b", hs_mark)
    assert env.idle_log[mark:] == [(aw[0] + 1, 0), (b[0] + 1, 1)], env.idle_log[mark:]

    # A read and a write that overlap: idle rises after the later of the two
    env.rb_hold = True
    mark, hs_mark = len(env.idle_log), len(env.handshakes)
    read = env.send_read(Burst(3, 0x01100, 7, 3, BURST_INCR))
    write = env.send_write(env.make_write(4, 0x01200, 1, 3, BURST_INCR))
    await wait_done(env, [write])
    await env.cycles(10)
    assert env.idle_log[-1][1] == 0, "idle with a read open"
    env.rb_hold = False
    await wait_done(env, [read])
    await env.cycles(4)
    first = min(env.handshake_cycles("ar", hs_mark) + env.handshake_cycles("aw", hs_mark))
    rlast = env.handshake_cycles("rlast", hs_mark)
    assert env.idle_log[mark:] == [(first + 1, 0), (rlast[0] + 1, 1)], env.idle_log[mark:]

    # Local errors answer without the device and still make the port busy in between
    mark, hs_mark = len(env.idle_log), len(env.handshakes)
    read = env.send_read(Burst(5, UNMAPPED, 3, 3, BURST_INCR))
    await wait_done(env, [read])
    write = env.send_write(env.make_write(6, 0x00400, 0, 3, BURST_FIXED))
    await wait_done(env, [write])
    await env.cycles(4)
    expected = [(env.handshake_cycles("ar", hs_mark)[0] + 1, 0),
                (env.handshake_cycles("rlast", hs_mark)[0] + 1, 1),
                (env.handshake_cycles("aw", hs_mark)[0] + 1, 0),
                (env.handshake_cycles("b", hs_mark)[0] + 1, 1)]
    assert env.idle_log[mark:] == expected, env.idle_log[mark:]

    # Random traffic with backpressure, every cycle checked against the model
    env.set_backpressure(0.3)
    env.p_rb_fill = 0.5
    env.p_wb_ready = 0.6
    mark = len(env.idle_log)
    await random_phase(env, 40, [0x0B000, 0x1B000, 0x22000])
    rises = [c for c, value in env.idle_log[mark:] if value]
    assert len(rises) >= 2, f"idle rose {len(rises)} times"
    assert env.idle_misses == 0


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def usable_at_enqueue(dut):
    """Reads and write chunks of a CS that lost VALID after their AR or AW are answered SLVERR."""
    env = await start(dut, 21)

    # A commit holds channel 0: a read and a write of CS 0 wait
    env.cs_held = 0b0011
    ref = bytearray(env.ref_mem)
    wb = env.make_write(4, 0x00800, 15, 3, BURST_INCR)
    held_write = env.send_write(wb, send_data=False)
    held_read = env.send_read(Burst(3, 0x00100, 7, 3, BURST_INCR))
    env.send_wdata(wb)
    await env.cycles(100)
    assert not held_read.done.is_set() and not held_write.done.is_set()
    assert not any(owner is wb for _, _, owner in env.push_log), "a word entered while held"

    # The switch ends with CS 0 no longer VALID
    env.expect_refused_read(held_read)
    env.expect_refused_write(held_write, ref)
    env.cs_ok = 0b1110
    env.cs_held = 0
    await wait_done(env, [held_read, held_write])

    # A refused read keeps its place behind a read of its ID on the same channel
    env.rb_hold = True
    first = env.send_read(Burst(6, 0x22200, 3, 3, BURST_INCR))
    refused = env.send_read(Burst(6, 0x00200, 3, 3, BURST_INCR))
    env.expect_refused_read(refused)
    await env.cycles(200)
    assert not first.done.is_set() and not refused.done.is_set()
    env.rb_hold = False
    await wait_done(env, [first, refused])

    # A write of three chunks whose data arrives now is dropped whole; CS 1 still writes
    ref = bytearray(env.ref_mem)
    long_write = env.send_write(env.make_write(2, 0x00400, 127, 3, BURST_INCR))
    env.expect_refused_write(long_write, ref)
    good_write = env.send_write(env.make_write(2, 0x22100, 7, 3, BURST_INCR))
    await wait_done(env, [long_write, good_write])

    # Usable again: the refused writes left the device as it was
    env.cs_ok = 0xF
    env.send_read(Burst(1, 0x00400, 127, 3, BURST_INCR))
    env.send_read(Burst(1, 0x00800, 15, 3, BURST_INCR))
    env.send_read(Burst(1, 0x22100, 7, 3, BURST_INCR))
    await env.quiesce()
    assert env.refused >= 2, env.refused


@cocotb.test(timeout_time=1000, timeout_unit="us")
async def buffered_chunk_across_switch(dut):
    """A chunk whose data started before a commit stops new chunks must reach its queue before the commit
    holds the channel, so it never enters for an unusable CS; a chunk not yet started waits and is refused."""
    env = await start(dut, 22)

    # Chunk A is buffered and its request waits, chunk B has 5 of its 64 beats in, chunk C none
    env.p_wrq_ready = 0.0
    whole = env.send_write(env.make_write(3, 0x00600, 15, 3, BURST_INCR))
    part_burst = env.make_write(5, 0x01000, 63, 3, BURST_INCR)
    part = env.send_write(part_burst, send_data=False)
    for i in range(5):
        env.w.send_nowait(AxiWTransaction(wdata=part_burst.data[i], wstrb=part_burst.strb[i], wlast=0))
    await env.cycles(60)
    ref = bytearray(env.ref_mem)
    late_burst = env.make_write(6, 0x01400, 7, 3, BURST_INCR)
    late = env.send_write(late_burst, send_data=False)
    assert int(dut.sp_wrq_valid.value), "the request of chunk A is not waiting"
    assert int(dut.sp_wr_open.value) == 0b01, "chunks A and B are not both open"

    # The commit stops new chunks of channel 0, and the open chunks still reach their queue
    env.cs_wr_held = 0b0011
    await env.cycles(40)
    assert int(dut.sp_wr_open.value) & 1, "open chunks forgotten while the decoder waits"
    env.p_wrq_ready = 1.0
    for i in range(5, part_burst.beats):
        env.w.send_nowait(AxiWTransaction(wdata=part_burst.data[i], wstrb=part_burst.strb[i],
                                          wlast=int(i == part_burst.length)))
    env.send_wdata(late_burst)
    for _ in range(2000):
        await RisingEdge(dut.clk)
        if not int(dut.sp_wr_open.value) & 1:
            break
    else:
        env.fail("started chunks never reached their queue")
    env.check()
    queued = env.wrq_log[-1][0]
    assert {e[1] for e in env.wrq_log} >= {3, 5}, env.wrq_log
    assert not any(owner is late_burst for _, _, owner in env.push_log), "chunk C started while stopped"

    # The commit holds the channel, and its switch ends with CS 0 no longer VALID
    env.cs_held = 0b0011
    await env.cycles(20)
    env.expect_refused_write(late, ref)
    env.cs_ok = 0b1110
    env.cs_held = env.cs_wr_held = 0
    await wait_done(env, [whole, part, late])
    assert whole.resp == part.resp == OKAY and late.resp != OKAY
    assert env.wrq_log[-1][0] == queued, "a chunk entered its queue after the switch"
    env.cs_ok = 0xF
    await env.quiesce()
