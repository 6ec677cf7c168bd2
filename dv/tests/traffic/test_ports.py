import cocotb
from cocotb.triggers import ClockCycles

from bench import REGIONS, UNMAPPED, TrafficBench
from env import regmap as rm
from model import tlm


def fits_4k(address, length):
    return (address & 0xFFF) + length <= 0x1000


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def both_ports_each_channel(dut):
    bench = TrafficBench(dut, seed=11)
    await bench.start(watchdog=150_000)
    rng = bench.rng

    # WRITES OF MIXED SHAPE
    written = []
    events = []
    for cs in (0, 2):
        for block in range(12):
            offset = 0x400 * block + rng.randrange(0x100)
            length = rng.choice([1, 2, 3, 7, 8, 13, 64, 100, 255, 512])
            size = rng.choice([0, 1, 2, 3]) if length < 64 else 3
            address = REGIONS[cs] + offset
            written.append((cs, address, length))
            events.append(bench.write(address, bench.data(length), awid=cs, size=size))
    await bench.wait(*events)
    bench.check("writes")

    # READ BACK FROM BOTH PORTS
    events = []
    for index, (cs, address, length) in enumerate(written):
        size = rng.choice([0, 1, 2, 3]) if length < 64 else 3
        events.append(bench.read(address, length, arid=cs + 1, size=size))
        line = address & ~63
        events.append(bench.fetch(line, 64, arid=index % 16))
        critical = (address & ~7) if fits_4k(address & ~7, 64) else line
        events.append(bench.fetch(critical, 64, arid=(index + 5) % 16, burst=tlm.BURST_WRAP))
    await bench.wait(*events)

    # NEVER-WRITTEN AREAS AND THE SECOND CS OF EACH CHANNEL
    events = []
    for cs in range(4):
        events.append(bench.read(REGIONS[cs] + 0x8000 + 8 * cs, 200, arid=4 + cs))
        events.append(bench.fetch(REGIONS[cs] + 0x9000, 128, arid=cs))
        events.append(bench.write(REGIONS[cs] + 0xA001, bench.data(77), awid=4 + cs))
    await bench.wait(*events)
    events = [bench.read(REGIONS[cs] + 0xA000, 80, arid=cs) for cs in range(4)]
    events += [bench.fetch(REGIONS[cs] + 0xA000, 128, arid=8 + cs) for cs in range(4)]
    await bench.wait(*events)

    # FULL LOAD: eight reads, eight writes and four XIP reads in flight together
    events = []
    for k in range(8):
        cs = (0, 2)[k % 2]
        events.append(bench.read(REGIONS[cs] + 0xC000 + 0x400 * (k // 2), 1024, arid=k))
        events.append(bench.write(REGIONS[cs] + 0xE000 + 0x200 * (k // 2), bench.data(512), awid=k))
    events += [bench.fetch(REGIONS[(1, 3)[k % 2]] + 0xC000 + 0x100 * k, 256, arid=k) for k in range(6)]
    await bench.wait(*events)
    peak = bench.sb.peak
    bench.log.info("most outstanding: %s", peak)
    assert peak == {"sys reads": 8, "sys writes": 8, "xip reads": 4}, f"full load reached only {peak}"
    await bench.finish()


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def same_id_across_channels(dut):
    bench = TrafficBench(dut, seed=12)
    await bench.start(watchdog=150_000)

    # Long reads go to channel 0 and short ones to channel 1, so a short read
    # could overtake a long one of its ID if the cross-channel hold were missing.
    for rid in (0, 3, 7):
        events = []
        for k in range(6):
            if k % 2 == 0:
                events.append(bench.read(REGIONS[0] + 0x1000 * rid + 0x200 * k, 512, arid=rid))
            else:
                events.append(bench.read(REGIONS[2] + 0x1000 * rid + 0x40 * k, 8 * k, arid=rid))
        await bench.wait(*events)
    bench.check("reads")

    # writes of one ID alternate between the channels, then reads of the same ID follow
    for wid in (1, 5):
        events = []
        for k in range(6):
            cs = 0 if k % 2 == 0 else 2
            length = 1024 if cs == 0 else 16
            address = REGIONS[cs] + 0x8000 + 0x1000 * wid + 0x400 * (k // 2)
            events.append(bench.write(address, bench.data(length), awid=wid))
            events.append(bench.read(address, length, arid=wid))
        await bench.wait(*events)

    # mixed: read on channel 0, write on channel 1, read on channel 1, all one ID
    for k in range(4):
        events = [
            bench.read(REGIONS[0] + 0x10000 + 0x100 * k, 256, arid=2),
            bench.write(REGIONS[2] + 0x10000 + 0x100 * k, bench.data(24), awid=2),
            bench.read(REGIONS[2] + 0x10000 + 0x100 * k, 24, arid=2),
        ]
        await bench.wait(*events)
    await bench.finish()


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def error_responses(dut):
    bench = TrafficBench(dut, seed=13)
    await bench.start(watchdog=150_000, regions={0: REGIONS[0], 2: REGIONS[2]})
    await bench.configure(1, base=REGIONS[1], enable=0)
    await bench.configure(3, base=REGIONS[3])
    env = bench.env

    # UNMAPPED, FIXED AND DISABLED: no device access at all
    await bench.drain()
    mark = env.snapshot()
    cases = [
        (UNMAPPED + 0x100, tlm.BURST_INCR, tlm.RESP_DECERR),
        (UNMAPPED + 0x7F8, tlm.BURST_WRAP, tlm.RESP_DECERR),
        (REGIONS[0] + 0x200, tlm.BURST_FIXED, tlm.RESP_SLVERR),
        (REGIONS[2] + 0x300, tlm.BURST_FIXED, tlm.RESP_SLVERR),
        (REGIONS[1] + 0x100, tlm.BURST_INCR, tlm.RESP_SLVERR),
    ]
    for address, burst, resp in cases:
        length = 64 if burst == tlm.BURST_WRAP else 32
        events = [
            bench.write(address, bench.data(length), awid=3, burst=burst),
            bench.read(address, length, arid=3, burst=burst),
            bench.fetch(address, length, arid=9, burst=burst),
        ]
        results = await bench.wait(*events)
        for result in results:
            assert int(result.resp) == resp, f"{address:#x} burst {burst}: {result.resp}, expected {tlm.RESP_NAMES[resp]}"
    await bench.drain()
    for channel, delta in enumerate(env.since(mark)):
        accesses = [b for b in delta["bursts"] if b["kind"] != "wake"]
        assert not accesses, f"channel {channel}: {len(accesses)} device accesses for locally answered transactions"
    bench.check("local errors")

    # an error keeps its place behind an earlier transaction of its ID
    events = [
        bench.read(REGIONS[0] + 0x4000, 1024, arid=6),
        bench.read(UNMAPPED, 16, arid=6),
        bench.read(REGIONS[2] + 0x4000, 64, arid=6),
        bench.read(REGIONS[0], 8, arid=6, burst=tlm.BURST_FIXED),
    ]
    await bench.wait(*events)

    # CODES NOT VALID
    await bench.set_valid(3, False)
    results = await bench.wait(bench.read(REGIONS[3] + 0x40, 16, arid=1), bench.write(REGIONS[3] + 0x40, bench.data(16), awid=1))
    assert all(int(r.resp) == tlm.RESP_SLVERR for r in results), "VALID=0 must answer SLVERR"
    await bench.set_valid(3, True)
    results = await bench.wait(bench.write(REGIONS[3] + 0x40, bench.data(16), awid=1), bench.read(REGIONS[3] + 0x40, 16, arid=1))
    assert all(int(r.resp) == tlm.RESP_OKAY for r in results), "VALID=1 must answer OKAY"

    # RWDS TIMEOUT: SLVERR, sticky status, and the device stays in service
    device = env.device(2)
    await env.write_reg("ERR", 0x3F)
    device.no_rwds = True
    bench.model.rwds_fault[2] = True
    results = await bench.wait(bench.read(REGIONS[2] + 0x6000, 64, arid=4), bench.fetch(REGIONS[2] + 0x7000, 32, arid=2))
    assert all(int(r.resp) == tlm.RESP_SLVERR for r in results), "reads of a silent device must answer SLVERR"
    for txn in bench.sb.completed_reads[-2:]:
        assert all(resp == tlm.RESP_SLVERR for resp in txn.beat_resp), f"{txn.port} read of a silent device: {txn.beat_resp}"
    await bench.drain()
    device.no_rwds = False
    bench.model.rwds_fault[2] = False
    err = await env.read_reg("ERR")
    assert (err >> rm.ERR_TIMEOUT_LSB) & 3 == 0b10, f"ERR {err:#x}: TIMEOUT of channel 1 expected"
    results = await bench.wait(bench.read(REGIONS[2] + 0x6000, 64, arid=4), bench.fetch(REGIONS[2] + 0x7100, 32, arid=2))
    assert all(int(r.resp) == tlm.RESP_OKAY for r in results), "device must serve again after a timeout"

    # the device falls silent in the middle of a two-page read
    await env.write_reg("ERR", 0x3F)
    long_read = bench.read(REGIONS[2] + 0x8000, 2048, arid=5)
    await bench.next_cycle_of(lambda: device.burst is not None)
    await ClockCycles(dut.clk, 200)
    device.no_rwds = True
    bench.model.rwds_fault[2] = True
    await bench.wait(long_read)
    beats = bench.sb.completed_reads[-1].beat_resp
    okay = beats.count(tlm.RESP_OKAY)
    assert 0 < okay < len(beats), f"silent mid-burst: {okay} of {len(beats)} beats OKAY, expected some of each"
    assert all(resp == tlm.RESP_SLVERR for resp in beats[okay:]), "SLVERR must run to the end of the read"
    await bench.drain()
    device.no_rwds = False
    bench.model.rwds_fault[2] = False
    err = await env.read_reg("ERR")
    assert (err >> rm.ERR_TIMEOUT_LSB) & 3 == 0b10, f"ERR {err:#x}: TIMEOUT of channel 1 expected"
    await bench.wait(bench.read(REGIONS[2] + 0x8000, 2048, arid=5))
    await bench.finish()


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def split_pieces_at_phy(dut):
    bench = TrafficBench(dut, seed=14)
    await bench.start(watchdog=150_000, regions={2: REGIONS[2]})
    await bench.configure(0, base=REGIONS[0], cs_max=200)
    await bench.configure(3, base=REGIONS[3], cs_max=120, wrap_mode=1, wrap_lg=7)
    env = bench.env
    await env.write_reg("CTRL", 0)  # no prefetch, so only requested lines reach the PHY
    cfg0 = bench.model.cfg[0]

    cases = [
        (0, 0x1000, 127, 3, tlm.BURST_INCR, "CS# limit"),
        (0, 0x2101, 37, 3, tlm.BURST_INCR, "CS# limit, odd start"),
        (0, 0x2A03, 200, 0, tlm.BURST_INCR, "CS# limit, narrow beats"),
        (2, 0x13F0, 74, 3, tlm.BURST_INCR, "page boundary"),
        (2, 0x2038, 7, 3, tlm.BURST_WRAP, "wrap in linear mode"),
        (2, 0x3000, 255, 3, tlm.BURST_INCR, "two pages"),
        (3, 0x5030, 15, 3, tlm.BURST_WRAP, "wrap command cut at the CS# limit"),
        (3, 0x5178, 15, 3, tlm.BURST_WRAP, "wrap command cut near its container end"),
        (3, 0x5238, 7, 3, tlm.BURST_WRAP, "64-byte wrap on a 128-byte device wrap"),
    ]
    for cs, offset, beats_minus_one, size, burst, name in cases:
        cfg = bench.model.cfg[cs]
        start, count, container = tlm.byte_range(offset, beats_minus_one, size, burst)
        device_wrap = cfg.device_wrap(container)
        expected = tlm.split_pieces(cfg, start, count, container, device_wrap)
        await bench.drain()
        channel = cs >> 1
        first = len(bench.sb.phy_bursts[channel])
        await bench.wait(bench.read(REGIONS[cs] + offset, count, arid=1, size=size, burst=burst))
        await bench.drain()
        seen = [b for b in bench.sb.phy_bursts[channel][first:] if b.kind == "read" and b.cs == cs]
        shown = [(hex(b.address), b.data_periods, "linear" if b.linear else "wrap") for b in seen]
        assert len(seen) == len(expected), f"{name}: read bursts {shown}, expected pieces {expected}"
        for burst_seen, (piece_start, piece_count) in zip(seen, expected):
            words = ((piece_start + piece_count + 1) >> 1) - (piece_start >> 1)
            assert burst_seen.address == piece_start & ~1, f"{name}: bursts {shown}, expected pieces {expected}"
            assert burst_seen.data_periods == words, f"{name}: bursts {shown}, expected pieces {expected}"
            assert burst_seen.linear != device_wrap, f"{name}: bursts {shown}, device wrap {device_wrap}"
        bench.log.info("%s: %d pieces as expected", name, len(expected))

    # a wrap command write cut at the limit lands in wrap order
    await bench.wait(bench.write(REGIONS[3] + 0x5330, bench.data(128), awid=1, burst=tlm.BURST_WRAP))
    await bench.wait(bench.read(REGIONS[3] + 0x5300, 128, arid=1), bench.read(REGIONS[3] + 0x5350, 128, arid=2, burst=tlm.BURST_WRAP))

    # an isolated write: chunks may chain, so its bursts lie between the two counts
    start, count = 0x4003, 1500
    first = len(bench.sb.phy_bursts[0])
    await bench.wait(bench.write(REGIONS[0] + start, bench.data(count), awid=2))
    await bench.drain()
    writes = [b for b in bench.sb.phy_bursts[0][first:] if b.kind == "write"]
    fewest = len(tlm.split_pieces(cfg0, start, count))
    most = sum(len(tlm.split_pieces(cfg0, s, n)) for s, n in tlm.write_chunks(start, count))
    shown = [(hex(b.address), b.data_periods) for b in writes]
    assert fewest <= len(writes) <= most, f"write split into {shown}, expected {fewest} to {most} bursts"
    assert writes[0].address == start & ~1, f"write bursts {shown} start elsewhere"
    for previous, burst in zip(writes, writes[1:]):
        assert burst.address == previous.address + 2 * previous.data_periods, f"write bursts {shown} are not contiguous"

    events = [bench.write(REGIONS[2] + 0x43F8, bench.data(40), awid=3)]
    await bench.wait(*events)
    await bench.wait(bench.read(REGIONS[0] + 0x4000, 1504, arid=2), bench.read(REGIONS[2] + 0x43F0, 64, arid=3))
    await ClockCycles(dut.clk, 10)
    await bench.finish()


@cocotb.test(timeout_time=3, timeout_unit="ms")
async def firmware_power_down(dut):
    bench = TrafficBench(dut, seed=15)
    await bench.start(watchdog=100_000)
    env = bench.env
    bench.model.strict_wake = True

    await bench.wait(bench.write(REGIONS[1] + 0x100, bench.data(64), awid=1), bench.write(REGIONS[0] + 0x100, bench.data(64), awid=0))
    await bench.drain()

    # MNT works only on a disabled CS
    await env.apb.write(0x020, rm.mnt(1, rm.OP_REG, rm.TMPL_DPD), error_expected=True)
    await bench.configure(1, base=REGIONS[1], enable=0)
    await env.power_down(1)
    assert bench.model.devices[1].power == tlm.POWER_DPD, f"CS 1 is {bench.model.devices[1].power} after the entry sequence"

    # the other CS of the channel keeps working while CS 1 is down, and CS 1 answers SLVERR untouched
    await bench.wait(
        bench.read(REGIONS[0] + 0x100, 64, arid=2),
        bench.fetch(REGIONS[0] + 0x400, 64, arid=3),
        bench.write(REGIONS[0] + 0x200, bench.data(32), awid=2),
        bench.read(REGIONS[1] + 0x100, 64, arid=3),
        bench.write(REGIONS[1] + 0x100, bench.data(8), awid=4),
    )
    await bench.drain()

    # after the wake the device holds its power-up contents again
    await env.wake(1)
    await bench.configure(1, base=REGIONS[1])
    await bench.wait(bench.read(REGIONS[1] + 0x100, 64, arid=4), bench.fetch(REGIONS[1] + 0x100, 64, arid=5))
    await bench.finish()


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def registers_read_back(dut):
    bench = TrafficBench(dut, seed=16)
    await bench.start(watchdog=100_000, regions={})
    env = bench.env
    regs = bench.sb.regs
    rng = bench.rng

    mapped = regs.addresses()
    per_cs_holes = [0x100 + 0x40 * cs + offset for cs in range(4) for offset in range(0x2C, 0x40, 4)]
    unmapped = per_cs_holes + [
        0x024, 0x030, 0x03C, 0x050, 0x05C, 0x064, 0x06C, 0x078, 0x0FC, 0x200, 0x3FC, 0x500, 0x7FC,
        0x900, 0xBFC, 0xCC8, 0xFFC, 0x1008, 0x11FC, 0x1C00, 0x1FFC, 0x2000, 0x3FFC,
    ]
    quiet = {0x00C, 0x020}  # COMMIT and MNT start channel work
    tables = [address for address in mapped if address >= 0x1200]

    # The scoreboard takes each transfer from the port monitor a cycle late, so every
    # access waits two cycles before the model is asked about the next one.
    async def read(address):
        allowed, _value, _mask = regs.read(address)
        value = await env.read_addr(address, error=allowed == {1})
        await ClockCycles(dut.clk, 2)
        return value

    async def write(address, value, strb=0xF):
        allowed = regs.expect_write(address, value, strb)
        await env.apb.write(address, value, strb=strb, error_expected=allowed == {1})
        await ClockCycles(dut.clk, 2)

    # RESET VALUES
    # The tables are RAM and read as X until they are loaded, so they are read only after.
    for address in mapped + unmapped:
        if address not in tables:
            await read(address)
    bench.check("reset values")
    for address in tables:
        await write(address, rng.getrandbits(32))

    # RANDOM VALUES UNDER RANDOM STROBES
    # PRED_CTRL goes last in each round, so the tables are written while the predictor is off.
    for _round in range(2):
        await write(0x1000, 0)
        order = [address for address in mapped + unmapped if address not in quiet and address != 0x1000]
        for address in order + [0x1000]:
            await write(address, rng.getrandbits(32), rng.randrange(16))
        for address in mapped + unmapped:
            await read(address)
    bench.check("read back")

    # PREDICTOR TABLES
    # Entries are written whole, and only while the predictor is off.
    await write(0x1000, 0)
    for address in rng.sample(tables, 24):
        await write(address, rng.getrandbits(32))
        await write(address, rng.getrandbits(32), rng.choice([0x0, 0x1, 0x3, 0x7, 0xE]))
        await read(address)
    await write(0x1000, 1)
    for address in rng.sample(tables, 24):
        await read(address)
        await write(address, rng.getrandbits(32))
    await write(0x1000, 0)
    for address in tables:
        await read(address)
    bench.check("predictor tables")

    # MNT refuses every kind but register write and wake
    for kind in (0, 1, 2, 5, 6, 7):
        await env.apb.write(0x020, kind << 4, error_expected=True)
        await read(0x020)
    await bench.finish()
