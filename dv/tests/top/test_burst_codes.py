import random

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly
from cocotbext.axi import AxiResp

from env import regmap as rm
from env.els_env import ElsEnv, WatchdogTimeout
from env.mirror import Mirror
from model import psram_phy as pm
from pred import pred_table as pt

MB = 1 << 20
REGIONS = {0: dict(base=0 * MB), 1: dict(base=1 * MB)}
RUN_CYCLES = 40_000
WRITE_GAP = (30, 200)
# Strobe codes that keep the default eye's sample inside its window at clk/2 for every tap size
SAFE_STROBES = range(0, 9)
# A STROBE write completes at the rising edge after cycle c, and a code can reach the PHY one cycle later
# while both CS# are still high. A burst whose CS# falls in cycle c + 1 or c + 2 may carry either code.
NEW_FROM = 3
NEAR = 12  # cycles after a write within which a burst counts as close to it
BLOCKS = 4  # workers per CS


async def worker(env, mirror, rng, cs, block, stop):
    """Writes and read-backs of one block of a CS, back to back, until ``stop`` is set."""
    base = REGIONS[cs]["base"] + block * 0x1000
    count = 0
    while not stop[0]:
        address = base + rng.randrange(0x800)
        length = rng.randint(2, 24)
        data = bytes(rng.randrange(256) for _ in range(length))
        result = await env.sys.write(address, data, awid=2 * block + cs)
        assert result.resp == AxiResp.OKAY, f"CS{cs} write at {address:#x}: {result.resp}"
        mirror.write(address, data)
        result = await env.sys.read(address, length, arid=2 * block + cs)
        assert result.resp == AxiResp.OKAY, f"CS{cs} read at {address:#x}: {result.resp}"
        assert result.data == mirror.expect(address, length), f"CS{cs} read at {address:#x}"
        count += 1
    return count


def expected_code(writes, start):
    """Strobe code of CS0 at cycle ``start`` from the writes [(cycle, code), ...], None when too close to one."""
    code = 0
    for cycle, value in writes:
        if start >= cycle + NEW_FROM:
            code = value
        elif start > cycle:
            return None
    return code


async def watch_writes(env, cs, writes):
    """Note (cycle, code) of every APB write to STROBE of ``cs``, in the PHY's cycle count, as it completes."""
    dut, phy = env.dut, env.phy[cs >> 1]
    address = rm.reg_addr("CS_STROBE", cs)
    while True:
        await FallingEdge(dut.clk)
        await ReadOnly()
        if dut.apb_psel.value == 1 and dut.apb_penable.value == 1 and dut.apb_pready.value == 1 \
                and dut.apb_pwrite.value == 1 and int(dut.apb_paddr.value) == address:
            writes.append((phy.cycle, int(dut.apb_pwdata.value) & 0xFF))


@cocotb.test()
async def top_burst_codes_firmware(dut):
    """STROBE of CS0 written every 30 to 200 cycles under back-to-back traffic of CS0 and CS1, and each burst
    carries the code STROBE shows when its CS# falls."""
    env = await ElsEnv.bring_up(dut, REGIONS, watchdog=RUN_CYCLES + 40_000)
    rng = random.Random(env.seed)
    mirror = Mirror(env)
    phy = env.phy[0]
    deskew = pm.DESKEW_RESET
    first = len(phy.bursts)

    stop = [False]
    workers = [cocotb.start_soon(worker(env, mirror, random.Random(f"{env.seed}:{cs}:{block}"), cs, block, stop))
               for cs in REGIONS for block in range(BLOCKS)]

    # FIRMWARE WRITES
    writes = []
    watcher = cocotb.start_soon(watch_writes(env, 0, writes))
    code, issued = 0, []
    end = phy.cycle + RUN_CYCLES
    while phy.cycle < end:
        await ClockCycles(dut.clk, rng.randint(*WRITE_GAP))
        code = rng.choice([value for value in SAFE_STROBES if value != code])
        await env.write_reg("CS_STROBE", 1 << rm.STROBE_VALID | code, 0)
        issued.append(code)
    await ClockCycles(dut.clk, 2)
    watcher.cancel()
    assert [value for _, value in writes] == issued, "the watcher missed a STROBE write"
    stop[0] = True
    done = [await task for task in workers]
    await env.wait_idle()

    # CODES AT EVERY CS0 BURST
    bursts = [b for b in phy.bursts[first:] if b["cs"] == 0 and b["codes"] is not None]
    judged, near, wrong = 0, 0, []
    for burst in bursts:
        want = expected_code(writes, burst["start"])
        if want is None:
            continue
        judged += 1
        near += any(0 < burst["start"] - cycle <= NEAR for cycle, _ in writes)
        if burst["codes"] != (want, deskew):
            last = max((w for w in writes if w[0] < burst["start"]), default=(0, 0))
            wrong.append(f"{burst['kind']} burst at cycle {burst['start']} carried strobe {burst['codes'][0]}, "
                         f"STROBE shows {want} since cycle {last[0]}")
    dut._log.info("%d STROBE writes, %d transfers per worker, %d CS0 bursts, %d judged, %d of them within %d "
                  "cycles after a write, %d with older codes", len(writes), min(done), len(bursts), judged, near,
                  NEAR, len(wrong))
    assert near >= 20, f"only {near} CS0 bursts started within {NEAR} cycles after a STROBE write"
    assert not wrong, f"{len(wrong)} of {judged} CS0 bursts: {wrong[0]}"
    mirror.check_logs(ordered=False)
    env.check_models()


# TRACKER MOVES
TRACKED = 2
STEPS = 40
STEP_CODES = (48, 64)  # 3 to 4 taps at 1/16 tap per code
READ_AFTER = (4, 23)  # cycles from the write to the read
POLL_SPAN = 12  # widest gap between the STROBE reads around a CS# fall that still tells its value


def strobe_at(polls, start):
    """STROBE code at cycle ``start`` from the reads [(first cycle, last cycle, code), ...] around it, or None."""
    before = [poll for poll in polls if poll[1] < start - 2]
    after = [poll for poll in polls if poll[0] > start + 1]
    if not before or not after:
        return None
    before, after = before[-1], after[0]
    if before[2] != after[2] or after[0] - before[1] > POLL_SPAN:
        return None
    return before[2]


@cocotb.test()
async def top_burst_codes_tracker(dut):
    """CS2 trained, probes off, predictor at 1/16 tap per code: after a sensor step of 3 to 4 taps, a 2-byte write
    and an 8-byte read 4 to 23 cycles later each carry the strobe STROBE shows when their CS# falls."""
    eyes = ["default", "default", "strict", "default"]
    env = await ElsEnv.bring_up(dut, {TRACKED: dict(base=2 * MB, valid=0)}, watchdog=400_000, eye=eyes)
    rng = random.Random(env.seed)
    mirror = Mirror(env)
    phy = env.phy[TRACKED >> 1]
    await env.load_pattern()

    # TRAIN, THEN TRACK WITHOUT PROBES
    await env.write_reg("TRAIN", 1 << TRACKED + rm.TRAIN_START_LSB)
    waited = 0
    while (await env.read_reg("TRAIN")) >> rm.TRAIN_START_LSB + TRACKED & 1:
        if waited > 60_000:
            raise WatchdogTimeout("training of CS2 still running")
        await ClockCycles(dut.clk, 100)
        waited += 100
    status = await env.read_reg("CS_TR_STATUS", TRACKED)
    assert status >> rm.TR_DONE & 1, f"training of CS2 ended with TR_STATUS {status:#x}"
    env.cs_cfg[TRACKED].valid = 1
    await env.write_reg("TRK_CFG", rm.trk_cfg(period=0), TRACKED)
    table = pt.PredTable.from_function(lambda code: code / 16.0, 1.0 / 32)
    await env.write_reg("PRED_CTRL", 0)
    for address, value in table.register_writes():
        await env.write_addr(address, value)
    await env.write_reg("PRED_CTRL", 1 << rm.PRED_EN)
    await env.next_reading()

    base = 2 * MB + 0x400
    data = bytes(rng.randrange(256) for _ in range(0x400))
    assert (await env.sys.write(base, data)).resp == AxiResp.OKAY
    mirror.write(base, data)
    await env.wait_idle()

    judged, wrong, moves = 0, [], 0
    code = env.temp_code
    for step in range(STEPS):
        # STEP WHILE IDLE
        code += rng.randint(*STEP_CODES) * (1 if step % 2 == 0 else -1)
        env.set_temperature(code)
        await env.next_reading()
        await ClockCycles(dut.clk, 20)

        # WRITE, THEN READ, WITH STROBE POLLED
        polls, stop = [], [False]

        async def poll():
            while not stop[0]:
                first = phy.cycle
                value = await env.read_reg("CS_STROBE", TRACKED) & 0xFF
                polls.append((first, phy.cycle, value))

        poller = cocotb.start_soon(poll())
        await ClockCycles(dut.clk, 8)
        mark = len(phy.bursts)
        address = base + 2 * rng.randrange(0x1FC)
        value = bytes(rng.randrange(256) for _ in range(2))
        write = env.sys.init_write(address, value, awid=1)
        mirror.write(address, value)
        await ClockCycles(dut.clk, rng.randint(*READ_AFTER))
        address = base + 8 * rng.randrange(0x7F)
        read = env.sys.init_read(address, 8, arid=2)
        await write.wait()
        await read.wait()
        assert read.data.resp == AxiResp.OKAY, f"read at {address:#x}: {read.data.resp}"
        assert read.data.data == mirror.expect(address, 8), f"read at {address:#x} after a sensor step"
        await env.wait_for(lambda: phy.idle(), limit=200)
        await ClockCycles(dut.clk, 8)
        stop[0] = True
        await poller

        bursts = [b for b in phy.bursts[mark:] if b["cs"] == TRACKED]
        strobes = [b["codes"][0] for b in bursts]
        moves += len(set(poll[2] for poll in polls)) - 1
        for burst in bursts:
            want = strobe_at(polls, burst["start"])
            if want is None:
                continue
            judged += 1
            if burst["codes"][0] != want:
                wrong.append(f"step {step}: {burst['kind']} burst at cycle {burst['start']} carried strobe "
                             f"{burst['codes'][0]}, STROBE read {want} around it (bursts carried {strobes})")
    dut._log.info("%d sensor steps, %d strobe moves seen, %d bursts judged, %d with older codes", STEPS, moves,
                  judged, len(wrong))
    assert moves >= STEPS, f"only {moves} strobe moves in {STEPS} steps of 3 to 4 taps"
    assert judged >= STEPS, f"only {judged} bursts could be judged"
    assert not wrong, f"{len(wrong)} of {judged} bursts: {wrong[0]}"
    mirror.check_logs()
    env.check_models()
