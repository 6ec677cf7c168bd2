import random
from bisect import bisect_left

import cocotb
from cocotb.triggers import ClockCycles, Event, FallingEdge, ReadOnly
from cocotbext.axi import AxiResp

from env import regmap as rm
from env.els_env import ElsEnv, test_seed
from env.mirror import Mirror
from model import live_codes as lc

MB = 1 << 20
ALL_CS = (0, 1, 2, 3)
REGISTERS = {"CS_STROBE": lc.STROBE, "CS_DESKEW_LO": lc.DESKEW_LO, "CS_DESKEW_HI": lc.DESKEW_HI}
NAMES = {offset: name[3:] for name, offset in REGISTERS.items()}
MARGIN = 3.0  # taps every DQ keeps inside its window, so data is right with old or new codes
OFFSETS = range(7)  # cycles from a write's access cycle to the next CS# fall of its CS
# A burst that would fall two or three cycles after a write's access cycle may be held until it
# carries the write, so these offsets need not be seen at the PHY. Writes are still aimed at them.
OFFSETS_HELD = (2, 3)
OFFSET_MIN = 6  # bursts each other offset must see, and writes aimed at every offset
WRITES = 420
WRITE_GAP = (10, 60)
GAPS_KEPT = 24  # recent CS# rise to next fall distances a write is aimed with
GAP_LONGEST = 40
WORKERS = 2  # per CS
SWITCH_ROUNDS = 4
HELD_BLOCK = 0x8000  # device offsets of the writes held by a switch
HELD_AFTER = 40  # cycles from the COMMIT write to the first held write
HELD_WRITES = 4


def regions(ck_div):
    return {cs: dict(base=cs * MB, ck_div=ck_div) for cs in ALL_CS}


# CODES INSIDE THE EYE
# Each DQ keeps strobe - deskew within BAND taps of a centre that every code pair can reach, and a
# deskew code is picked within half of that, so a later strobe write always has other codes to take.
BAND = 6


def centres(eye, ck_div, cycle):
    """Per DQ, the strobe - deskew difference to aim at: the eye centre, or the nearest reachable one."""
    return [min(max(-eye.position(bit, 0, 0, ck_div, cycle), BAND + 4 - 31), 255 - BAND) for bit in range(8)]


def inside(eye, codes, ck_div, cycle):
    return all(abs(eye.position(bit, codes.strobe, codes.deskew[bit], ck_div, cycle))
               <= eye.half_width(ck_div, bit) - MARGIN for bit in range(8))


def strobe_choices(aims, deskew=None):
    low, high = 0, 255
    for bit, aim in enumerate(aims):
        low, high = max(low, round(aim) - BAND // 2), min(high, round(aim) + BAND // 2 + 31)
        if deskew is not None:
            low, high = max(low, deskew[bit] + round(aim) - BAND), min(high, deskew[bit] + round(aim) + BAND)
    return list(range(low, high + 1))


def deskew_choices(aim, strobe):
    return [code for code in range(32) if abs(strobe - code - round(aim)) <= BAND // 2]


def pick_codes(rng, eye, ck_div, cycle):
    """Random strobe and deskew codes that keep every DQ inside the eye."""
    aims = centres(eye, ck_div, cycle)
    strobe = rng.choice(strobe_choices(aims))
    codes = lc.Codes(strobe, [rng.choice(deskew_choices(aim, strobe)) for aim in aims], 1)
    assert inside(eye, codes, ck_div, cycle), f"picked codes {codes} outside the eye"
    return codes


def pick_write(rng, eye, ck_div, cycle, codes, register):
    """Data of a write to ``register`` that changes its field and keeps the codes inside the eye, or None."""
    aims = centres(eye, ck_div, cycle)
    if register == "CS_STROBE":
        choices = [strobe for strobe in strobe_choices(aims, codes.deskew) if strobe != codes.strobe]
        if not choices:
            return None
        data = 1 << lc.VALID_BIT | rng.choice(choices)
    else:
        bits = range(6) if register == "CS_DESKEW_LO" else range(6, 8)
        deskew = list(codes.deskew)
        for bit in bits:
            choices = deskew_choices(aims[bit], codes.strobe)
            deskew[bit] = rng.choice([code for code in choices if code != deskew[bit]] or choices)
        data = rm.deskew_words(deskew)[0 if register == "CS_DESKEW_LO" else 1]
    after = codes.written(REGISTERS[register], data, 0xF)
    assert inside(eye, after, ck_div, cycle), f"write of {register} would leave {after} outside the eye"
    return data


# APB AND PHY MONITOR
class Monitor:
    """Samples the APB port and both PHYs at every falling edge, in the cycle count of PHY 0."""

    def __init__(self, env):
        self.env = env
        self.timeline = lc.LiveCodes()
        self.writes = []  # (cs, register offset, access cycle)
        self.commits = []  # access cycles of writes to COMMIT
        self.bursts = []  # dict(cs, fall, rise, strobe, deskew, ck_div, changed)
        self.rise = [Event() for _ in range(2)]
        self.rises = [[], []]  # CS# rise cycles per channel
        self.falls = {cs: [] for cs in ALL_CS}
        self._open = [None, None]
        self._task = None

    def start(self):
        self._task = cocotb.start_soon(self._run())

    def stop(self):
        self._task.cancel()

    async def _run(self):
        dut, env = self.env.dut, self.env
        pins = [[getattr(dut, f"phy{ch}_{name}") for name in ("cs_n", "strobe_code", "deskew_code", "ck_div")]
                for ch in range(2)]
        commit = rm.reg_addr("COMMIT")
        while True:
            await FallingEdge(dut.clk)
            await ReadOnly()
            cycle = env.phy[0].cycle
            if dut.rst_n.value != 1:
                self.timeline.reset(cycle)
                self._open = [None, None]
                continue

            # REGISTER WRITES
            if dut.apb_psel.value == 1 and dut.apb_penable.value == 1 and dut.apb_pready.value == 1 \
                    and dut.apb_pwrite.value == 1 and dut.apb_pslverr.value == 0:
                address = int(dut.apb_paddr.value)
                decoded = lc.LiveCodes.decode(address)
                if decoded is not None:
                    cs, offset = decoded
                    self.timeline.write(cs, offset, int(dut.apb_pwdata.value), int(dut.apb_pstrb.value), cycle + 1,
                                        f"{NAMES[offset]} write in access cycle {cycle}")
                    self.writes.append((cs, offset, cycle))
                elif address & 0x3FFC == commit:
                    self.commits.append(cycle)

            # BURSTS
            for ch, (cs_n, strobe, deskew, ck_div) in enumerate(pins):
                low = 3 & ~int(cs_n.value)
                burst = self._open[ch]
                if burst is not None and not low >> (burst["cs"] & 1) & 1:
                    burst["rise"] = cycle
                    self.bursts.append(burst)
                    self._open[ch] = burst = None
                    self.rises[ch].append(cycle)
                    self.rise[ch].set()
                    self.rise[ch].clear()
                codes = (int(strobe.value), int(deskew.value))
                if burst is None and low:
                    self.falls[2 * ch + (0 if low & 1 else 1)].append(cycle)
                    self._open[ch] = dict(cs=2 * ch + (0 if low & 1 else 1), fall=cycle, strobe=codes[0],
                                          deskew=codes[1], ck_div=int(ck_div.value), changed=None)
                elif burst is not None and burst["changed"] is None and codes != (burst["strobe"], burst["deskew"]):
                    burst["changed"] = (cycle, codes)


def kinds(env):
    return {(record["cs"], record["start"]): record["kind"] for phy in env.phy for record in phy.bursts}


def judge(env, monitor):
    """Every burst against the codes its CS held in the cycle before CS# fell, and every wake pulse against
    the codes of the channel's last burst, or the reset codes when none has run since reset.

    Returns the number judged, the pattern reads left out, and the findings of wake pulses, of other
    bursts and of codes that changed with CS# low.
    """
    kind_of = kinds(env)
    judged, exempt = 0, 0
    wakes, wrong, changed = [], [], []
    last = [(lc.Codes(), "reset"), (lc.Codes(), "reset")]
    for burst in monitor.bursts:
        cs, fall = burst["cs"], burst["fall"]
        kind = kind_of.get((cs, fall), "unknown")
        carried = bus_codes(burst["strobe"], burst["deskew"])
        if burst["changed"] is not None:
            cycle, codes = burst["changed"]
            changed.append(f"CS{cs} {kind} burst from cycle {fall}: codes changed to {bus_codes(*codes)} in cycle "
                           f"{cycle} with CS# low")
        if kind == "pattern":
            exempt += 1
            last[cs >> 1] = (carried, f"pattern read in cycle {fall}")
            continue
        judged += 1
        if kind == "wake":
            codes, source = last[cs >> 1]
            if carried.key() != codes.key():
                wakes.append(f"CS{cs} wake pulse with CS# falling in cycle {fall} carried {carried}, expected "
                             f"{codes} of the channel's last burst ({source})")
                burst["wrong"] = True
            continue
        edge, codes, source = monitor.timeline.burst_entry(cs, fall)
        last[cs >> 1] = (codes, f"CS{cs} {kind} burst in cycle {fall}")
        if carried.key() != codes.key():
            nearby = [entry for entry in monitor.timeline.entries[cs]
                      if fall - 8 <= entry[0] <= fall + 1 and entry[0] != edge]
            wrong.append(f"CS{cs} {kind} burst with CS# falling in cycle {fall} carried {carried}, expected {codes} "
                         f"from the {source}" + "".join(f"; {entry[2]}: {entry[1]}" for entry in nearby))
            burst["wrong"] = True
    return judged, exempt, wakes, wrong, changed


def bus_codes(strobe, deskew):
    return lc.Codes(strobe, [(deskew >> (5 * bit)) & 0x1F for bit in range(8)], 1)


def check(dut, judged, wakes, wrong, changed):
    for line in (wrong + wakes)[:8]:
        dut._log.info("%s", line)
    assert not changed, f"{len(changed)} bursts changed codes with CS# low: {changed[0]}"
    assert not wrong, f"{len(wrong)} of {judged} bursts carried other codes than the rule gives: {wrong[0]}"
    assert not wakes, f"{len(wakes)} wake pulses carried other codes than the rule gives: {wakes[0]}"


def rise_gaps(monitor, cs):
    """Cycles from the recent CS# rises of the channel of ``cs`` to the next CS# fall of ``cs``."""
    falls = monitor.falls[cs]
    gaps = []
    for rise in reversed(monitor.rises[cs >> 1]):
        index = bisect_left(falls, rise)
        if index < len(falls) and falls[index] - rise <= GAP_LONGEST:
            gaps.append(falls[index] - rise)
        if len(gaps) == GAPS_KEPT:
            break
    return gaps


def offsets(monitor):
    """Cycles from each write's access cycle to the next CS# fall of its CS, with that burst."""
    falls = {cs: [burst for burst in monitor.bursts if burst["cs"] == cs] for cs in ALL_CS}
    found = []
    for cs, _offset, access in monitor.writes:
        following = [burst for burst in falls[cs] if burst["fall"] >= access]
        if following:
            found.append((following[0]["fall"] - access, following[0]))
    return found


async def worker(env, mirror, rng, cs, index, stop):
    """Short writes and read-backs of one block of a CS, back to back, until ``stop`` is set."""
    base = cs * MB + index * 0x1000
    ident = (cs * WORKERS + index) & 7
    count = 0
    while not stop[0]:
        address = base + rng.randrange(0x800)
        length = rng.randint(2, 24)
        data = bytes(rng.randrange(256) for _ in range(length))
        result = await env.sys.write(address, data, awid=ident)
        assert result.resp == AxiResp.OKAY, f"CS{cs} write at {address:#x}: {result.resp}"
        mirror.write(address, data)
        result = await env.sys.read(address, length, arid=ident)
        assert result.resp == AxiResp.OKAY, f"CS{cs} read at {address:#x}: {result.resp}"
        assert result.data == mirror.expect(address, length), f"CS{cs} read at {address:#x}"
        count += 1
    return count


async def bring_up(dut, ck_div, watchdog):
    env = ElsEnv(dut, seed=test_seed())
    await env.start()
    monitor = Monitor(env)
    monitor.start()
    env.start_watchdog(watchdog)
    await env.load_templates()
    rng = random.Random(f"{env.seed}:codes")
    for cs, fields in regions(ck_div).items():
        codes = pick_codes(rng, env.device(cs).eye, ck_div, env.phy[cs >> 1].cycle)
        await env.configure_cs(cs, strobe=codes.strobe, deskew=list(codes.deskew), **fields)
        await env.write_reg("TRK_CFG", rm.trk_cfg(en=0), cs)
    return env, monitor


def start_workers(env, mirror, stop):
    return [cocotb.start_soon(worker(env, mirror, random.Random(f"{env.seed}:{cs}:{index}"), cs, index, stop))
            for cs in ALL_CS for index in range(WORKERS)]


async def firmware_writes(dut, ck_div):
    env, monitor = await bring_up(dut, ck_div, watchdog=200_000)
    rng = random.Random(env.seed)
    mirror = Mirror(env)
    stop = [False]
    workers = start_workers(env, mirror, stop)

    # WRITES AIMED AT AN OFFSET
    # A write is aimed from a CS# rise of its channel, with a recent distance from such a rise to
    # the next CS# fall of its CS and the lag from the call to the access cycle.
    issued, lag = 0, 2
    aimed = {offset: 0 for offset in OFFSETS}
    while issued < WRITES:
        cs = rng.choice(ALL_CS)
        register = rng.choice(list(REGISTERS))
        await ClockCycles(dut.clk, rng.randint(*WRITE_GAP))
        gaps = rise_gaps(monitor, cs)
        await monitor.rise[cs >> 1].wait()
        await FallingEdge(dut.clk)
        if gaps:
            target = rng.choice(OFFSETS)
            delay = rng.choice(gaps) - target - lag
            if delay < 0:
                continue
            aimed[target] += 1
            if delay:
                await ClockCycles(dut.clk, delay)
        phy = env.phy[cs >> 1]
        called, count = env.phy[0].cycle, len(monitor.writes)
        codes = monitor.timeline.entries[cs][-1][1]
        data = pick_write(rng, env.device(cs).eye, ck_div, phy.cycle, codes, register)
        if data is None:
            register = "CS_DESKEW_LO"
            data = pick_write(rng, env.device(cs).eye, ck_div, phy.cycle, codes, register)
        await env.write_reg(register, data, cs)
        while len(monitor.writes) == count:
            await FallingEdge(dut.clk)
        lag = monitor.writes[-1][2] - called
        issued += 1
    await ClockCycles(dut.clk, 2)
    assert len(monitor.writes) == WRITES + 3 * len(ALL_CS), "the monitor missed a code write"
    stop[0] = True
    done = [await task for task in workers]
    await env.wait_idle()
    monitor.stop()

    # OFFSETS, KINDS AND CODES
    kind_of = kinds(env)
    seen = offsets(monitor)
    histogram = {offset: 0 for offset in OFFSETS}
    near_kinds = {}
    for offset, burst in seen:
        if offset in histogram:
            histogram[offset] += 1
            kind = kind_of.get((burst["cs"], burst["fall"]), "unknown")
            near_kinds[kind] = near_kinds.get(kind, 0) + 1
    per_target = {}
    for cs, offset, _access in monitor.writes:
        per_target[(cs, offset)] = per_target.get((cs, offset), 0) + 1
    judged, exempt, wakes, wrong, changed = judge(env, monitor)
    failing = {offset: sum(1 for found, burst in seen if found == offset and burst.get("wrong")) for offset in OFFSETS}
    dut._log.info("bursts with other codes by offset %s", failing)
    dut._log.info("%d code writes, %d transfers per worker at least, %d bursts judged, %d pattern reads exempt, "
                  "aimed at offsets %s, seen at offsets %s, kinds within 6 cycles %s, %d bursts and %d wakes with "
                  "other codes", len(monitor.writes), min(done), judged, exempt, aimed, histogram, near_kinds,
                  len(wrong), len(wakes))
    check(dut, judged, wakes, wrong, changed)
    short = [offset for offset, count in aimed.items() if count < OFFSET_MIN]
    assert not short, f"writes aimed at offsets {short} fewer than {OFFSET_MIN} times: {aimed}"
    short = [offset for offset, count in histogram.items() if count < OFFSET_MIN and offset not in OFFSETS_HELD]
    assert not short, f"offsets {short} seen fewer than {OFFSET_MIN} times: {histogram}"
    assert near_kinds.get("read", 0) >= OFFSET_MIN and near_kinds.get("write", 0) >= OFFSET_MIN, \
        f"reads and writes right after a code write: {near_kinds}"
    missing = [(cs, offset) for cs in ALL_CS for offset in REGISTERS.values() if per_target.get((cs, offset), 0) < 8]
    assert not missing, f"too few writes of (CS, register) {missing}"
    mirror.check_logs(ordered=False)
    env.check_models()


@cocotb.test()
async def top_live_code_writes_half(dut):
    """Firmware writes of STROBE and DESKEW of all four CS at clk/2, 0 to 6 cycles before CS# falls, under
    back-to-back reads and writes: every burst carries the codes its CS held in the cycle before CS# fell."""
    await firmware_writes(dut, 0)


@cocotb.test()
async def top_live_code_writes_quarter(dut):
    """The same at clk/4."""
    await firmware_writes(dut, 1)


async def held_traffic(env, mirror, rng, monitor, mark, base, pending):
    """Short writes issued while a commit is pending, after its hold has certainly started."""
    while len(monitor.commits) <= mark:
        await ClockCycles(env.dut.clk, 1)
    await ClockCycles(env.dut.clk, HELD_AFTER)
    tasks = []
    for index in range(HELD_WRITES):
        if pending[0]:
            break
        data = bytes(rng.randrange(256) for _ in range(8))
        mirror.write(base + 8 * index, data)
        tasks.append(cocotb.start_soon(env.sys.write(base + 8 * index, data, awid=7)))
        await ClockCycles(env.dut.clk, 6)
    for task in tasks:
        assert (await task).resp == AxiResp.OKAY
    return len(tasks)


@cocotb.test()
async def top_live_code_set_load(dut):
    """Ratio switches of CS0 and CS3 under traffic of all four CS, onto a set firmware restored and back onto the
    set written back at the switch away: every burst held by the commit carries the set's codes at the new ratio."""
    env, monitor = await bring_up(dut, 0, watchdog=300_000)
    rng = random.Random(env.seed)
    mirror = Mirror(env)
    stop = [False]
    workers = start_workers(env, mirror, stop)
    switched = (0, 3)
    sets = {cs: {} for cs in switched}
    checked, held = [], []

    for round_ in range(SWITCH_ROUNDS):
        for cs in switched:
            cfg = env.cs_cfg[cs]
            phy = env.phy[cs >> 1]
            eye = env.device(cs).eye
            old, new = cfg.ck_div, 1 - cfg.ck_div
            await ClockCycles(dut.clk, rng.randint(200, 600))

            # FIRMWARE CODES, THEN THE SET OF THE NEW RATIO
            if new == 1:
                codes = pick_codes(rng, eye, old, phy.cycle)
                for register in REGISTERS:
                    await env.write_reg(register, codes.words()[list(REGISTERS).index(register)], cs)
                target = pick_codes(rng, eye, new, phy.cycle)
                words = rm.tset_words(target.strobe, target.deskew, early=target.strobe, late=target.strobe,
                                      align=env.temp_code, drift=0, valid=1, ref_ok=0, frac=0, width=0)
                for word, value in enumerate(words):
                    await env.write_addr(rm.tset_addr(cs, new, word), value)
                sets[cs][new] = target
            else:
                # A switch away from VALID live codes writes them back into the set of its ratio
                assert sets[cs].get(new) is not None
                target = sets[cs][new]
            await ClockCycles(dut.clk, rng.randint(0, 40))

            # SWITCH UNDER TRAFFIC
            live = monitor.timeline.entries[cs][-1][1]
            mark = len(monitor.commits)
            await env.write_reg("CS_CFG", rm.cs_cfg(ck_div=new, lat=cfg.lat, wrap_lg=cfg.wrap_lg,
                                                    size_lg=cfg.size_lg, page_lg=cfg.page_lg), cs)
            held_base = cs * MB + HELD_BLOCK + len(checked) * 0x100
            pending = [False]
            feeder = cocotb.start_soon(held_traffic(env, mirror, rng, monitor, mark, held_base, pending))
            await env.commit(1 << cs)
            pending[0] = True
            issued = await feeder
            cfg.ck_div = new
            ended = phy.cycle
            requested = monitor.commits[mark]
            sets[cs][old] = live
            value = await env.read_reg("CS_STROBE", cs) & 0xFF
            low = await env.read_reg("CS_DESKEW_LO", cs)
            high = await env.read_reg("CS_DESKEW_HI", cs)
            shown = lc.Codes(value, [(low >> (5 * bit)) & 0x1F for bit in range(6)] + [high & 0x1F, high >> 5], 1)
            assert shown.key() == target.key(), \
                f"round {round_}, CS{cs} at clk/{2 << new}: live codes read {shown}, the set holds {target}"

            # BURSTS AROUND THE SWITCH
            def after():
                return [burst for burst in monitor.bursts if burst["cs"] == cs and burst["fall"] > requested]

            await env.wait_for(lambda: any(burst["ck_div"] == new for burst in after()), limit=2000)
            around = after()
            first = next(burst for burst in around if burst["ck_div"] == new)
            late = [burst for burst in around if burst["fall"] < first["fall"] and burst["ck_div"] != old]
            assert not late, f"round {round_}: CS{cs} burst in cycle {late[0]['fall']} at neither ratio"
            monitor.timeline.load(cs, target, first["fall"] - 1, source=f"set load of round {round_}")
            checked.append((cs, new, first["fall"] - ended, first["fall"]))
            held.append((cs, new, held_base, issued))

    await ClockCycles(dut.clk, 400)
    stop[0] = True
    done = [await task for task in workers]
    await env.wait_idle()
    monitor.stop()

    # RATIO AND CODES OF EVERY BURST
    # HELD TRAFFIC RAN AFTER THE LOAD
    for cs, new, base, issued in held:
        words = range((base & (MB - 1)) >> 1, ((base & (MB - 1)) + 0x100) >> 1)
        runs = [record for record in env.phy[cs >> 1].bursts
                if record["cs"] == cs and record["kind"] in ("read", "write") and record["word_addr"] in words]
        assert any(record["ck_div"] == new for record in runs), \
            f"CS{cs}: of {issued} transfers issued during the switch to clk/{2 << new}, " \
            f"{sum(record['ck_div'] == new for record in runs)} of {len(runs)} bursts ran at the new ratio"
        result = await env.sys.read(base, 0x40)
        assert result.data == mirror.expect(base, 0x40), f"CS{cs}: data written during the switch to clk/{2 << new}"

    ratios = []
    for burst in monitor.bursts:
        changes = [new for cs, new, _gap, fall in checked if cs == burst["cs"] and fall <= burst["fall"]]
        if burst["ck_div"] != (changes[-1] if changes else 0):
            ratios.append(f"CS{burst['cs']} burst in cycle {burst['fall']} at clk/{2 << burst['ck_div']}")
    assert not ratios, f"{len(ratios)} bursts at the other ratio: {ratios[0]}"
    judged, exempt, wakes, wrong, changed = judge(env, monitor)
    dut._log.info("%d switches, first burst at the new ratio against the commit's end %s, %d transfers per worker "
                  "at least, %d bursts judged, %d pattern reads exempt, %d bursts and %d wakes with other codes",
                  len(checked), [gap for _cs, _new, gap, _fall in checked], min(done), judged, exempt, len(wrong),
                  len(wakes))
    check(dut, judged, wakes, wrong, changed)
    mirror.check_logs(ordered=False)
    env.check_models()


@cocotb.test()
async def top_live_code_wakes(dut):
    """Wake pulses of the enabling commits at bring-up and through MNT after new firmware codes, with register
    writes through MNT and short traffic between them: every wake pulse keeps the codes of the channel's last
    burst, and every other burst carries the codes its CS held in the cycle before CS# fell."""
    env, monitor = await bring_up(dut, 0, watchdog=120_000)
    rng = random.Random(env.seed)
    mirror = Mirror(env)

    for cs in ALL_CS:
        eye = env.device(cs).eye
        phy = env.phy[cs >> 1]
        await env.sleep(cs)
        mirror.lose(cs)
        codes = pick_codes(rng, eye, 0, phy.cycle)
        await env.set_codes(cs, codes.strobe, list(codes.deskew))
        await env.wake(cs)
        codes = pick_codes(rng, eye, 0, phy.cycle)
        await env.configure_cs(cs, strobe=codes.strobe, deskew=list(codes.deskew), **regions(0)[cs])
        address = cs * MB + 0x100 + rng.randrange(0x100)
        data = bytes(rng.randrange(256) for _ in range(16))
        assert (await env.sys.write(address, data)).resp == AxiResp.OKAY
        mirror.write(address, data)
        result = await env.sys.read(address, 16)
        assert result.data == mirror.expect(address, 16), f"CS{cs} read after its wake"
    await env.wait_idle()
    monitor.stop()

    judged, exempt, wakes, wrong, changed = judge(env, monitor)
    count = sum(1 for burst in monitor.bursts if kinds(env).get((burst["cs"], burst["fall"])) == "wake")
    dut._log.info("%d bursts judged, %d of them wake pulses, %d pattern reads exempt, %d bursts and %d wakes with "
                  "other codes", judged, count, exempt, len(wrong), len(wakes))
    assert count >= 2 * len(ALL_CS), f"only {count} wake pulses"
    mirror.check_logs()
    env.check_models()
    check(dut, judged, wakes, wrong, changed)
