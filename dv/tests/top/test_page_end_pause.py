import os
import random

import cocotb
from cocotb.triggers import ClockCycles
from cocotbext.axi import AxiBurstType, AxiResp

from env import regmap as rm
from env.checks import Checks
from env.els_env import test_seed
from model import psram_phy as pm
from model.page_end_ref import Limits, PageEndReference
from model.tlm import XIP_LINE
from traffic.bench import TrafficBench

PAGE_LG = 9
PAGE = 1 << PAGE_LG
TIMEOUT = 12
PAGES = 48  # pages of CS0 whose last 64 bytes are written first
XIP_PAGES = range(PAGES, PAGES + 16)  # pages left to XIP, so every fetch misses
CUSTOMER = dict(lat=6, page_lg=PAGE_LG, timeout=TIMEOUT)
# A pause of 16 beats leaves at most 8 returned words without a byte, 9 at an odd start
SHORT_PAUSES = (1, 16)
# From 2 * TIMEOUT + 1 beats on, TIMEOUT words in a row bring no byte at any start
LONG_PAUSES = (2 * TIMEOUT + 1, 2 * TIMEOUT + 16)
FIRST_PAUSE = 3  # beats, the customer's pause, which leaves the last bytes of a short page-end read owed
SHORT_LIMIT = dict(CUSTOMER, cs_max=66, hmin=2)  # D = 16
SWEEP_LIMITS = (12, 14, 16, 18, 20)  # D of the sweep's CS# limits
SWEEP_READS = 24
SWEEP_PAUSES = (2, 22)  # beats, every one shorter than TIMEOUT words
SWEEP_AFTER = (1, 6)  # data beats before the pause
# With PAGE_END_RESUME_AT_WORD=1 a resume may also start at its first missing byte's word, as it did before
# resumes took a lead, so that a design without the lead runs the sweep to its end
RESUME_AT_WORD = os.environ.get("PAGE_END_RESUME_AT_WORD") == "1"


class PieceTrack:
    """Pieces of one read or line fill, followed burst by burst. After each burst it keeps every start the next
    burst may take: the resume of a piece left short, or the next piece, which may also have been taken on by
    the burst and cut."""

    def __init__(self, pieces, limits):
        self.pieces = pieces
        self.limits = limits
        self.reference = PageEndReference(limits, 0, 0)
        self.index = 0
        self.resume = False
        self.missing = pieces[0][0] if pieces else None
        self.options = {self.missing & ~1: (False, 0, self.missing)} if pieces else {}

    def resume_start(self, missing):
        return self.reference.resume_start(missing)

    def take(self, start, timed_out):
        """Check where a burst starts. Returns None for a piece's first burst, or for a resume "lead" when it
        starts at its lead, "no lead" when it starts at its missing byte's word inside the lead span, and
        "resume" otherwise, then a fault or None."""
        self.resume = False
        if start in self.options:
            self.resume, self.index, self.missing = self.options[start]
            if not self.resume:
                return None, None
            if start < self.missing & ~1:
                return "lead", None
            return "no lead" if start > self.resume_start(self.missing) else "resume", None
        if timed_out:
            for index in range(self.index + 1, len(self.pieces)):
                if start == self.pieces[index][0] & ~1:
                    self.index, self.missing = index, self.pieces[index][0]
                    return None, None
        expected = ", ".join(f"{option:#x} ({'resume' if resume else 'piece'} from byte {missing:#x})"
                             for option, (resume, _, missing) in sorted(self.options.items()))
        self.index = len(self.pieces)
        return None, f"starts at {start:#x} where the burst may start at {expected or 'no byte'}"

    def close(self, start, bytes_read):
        """Follow the pieces past the bytes a burst read."""
        self.options = {}
        if self.index >= len(self.pieces):
            return
        end = start + bytes_read
        missing = max(self.missing, end)
        index = self.index
        if missing <= self.pieces[index][1]:
            # A resume after a resume that brought no byte of its piece takes no lead
            empty = self.resume and end <= self.missing
            self.options[missing & ~1 if empty else self.resume_start(missing)] = (True, index, missing)
            if RESUME_AT_WORD:
                self.options[missing & ~1] = (True, index, missing)
            return
        while index + 1 < len(self.pieces):
            following = self.pieces[index + 1]
            self.options.setdefault(following[0] & ~1, (False, index + 1, following[0]))
            if not self.reference.chains(start, self.pieces[index], following):
                return
            index += 1
            missing = max(following[0], end)
            if missing <= following[1]:
                self.options[self.resume_start(missing)] = (True, index, missing)
                if RESUME_AT_WORD:
                    self.options[missing & ~1] = (True, index, missing)
                return


class PageEndRun:
    """CS0 alone with the TLM scoreboard, and one read at a time against a device that pauses RWDS after the
    first data beat of every read burst."""

    def __init__(self, dut, case, rx_delay=None):
        self.dut = dut
        self.rng = random.Random(f"page-end:{test_seed()}:{case}")
        if rx_delay is None:
            rx_delay = self.rng.randint(*pm.RX_DELAY_RANGE)
        self.bench = TrafficBench(dut, test_seed(), rx_delay=rx_delay)
        self.env = self.bench.env
        self.sb = self.bench.sb
        self.device = self.env.device(0)
        self.reads = 0
        self.failures = []
        self.claimed = set()  # scoreboard errors already reported with their read
        self.xip_pages = self.rng.sample(XIP_PAGES, len(XIP_PAGES))
        self.burst_faults = []
        self.longest_low = 0
        self.holds = 0
        self.resumed = 0  # reads whose resumes met the long pause or the silent device
        self.past_page = 0  # bursts that took the one byte past the page end
        self.resume_kinds = {"lead": 0, "no lead": 0, "resume": 0}
        self.last_resp = None
        self.last_bursts = []

    async def start(self, watchdog, **fields):
        self.sb.strict_resume = True  # one read at a time, so a start ahead of where the last stopped resumes it
        await self.bench.start(watchdog, regions={0: 0}, **fields)
        for phy in self.env.phy:
            phy.strict_timing = True
        self.dut._log.info("receive delay %d cycles", self.env.phy[0].rx_delay)

    async def configure(self, **fields):
        await self.bench.drain()
        await self.bench.configure(0, base=0, **fields)

    async def preload(self):
        """Random bytes in the last 64 bytes of every read page."""
        events = []
        for page in range(PAGES):
            address = (page + 1) * PAGE - 64
            events.append(self.bench.write(address, self.bench.data(64), awid=page % 8))
        await self.bench.wait(*events)
        await self.bench.drain()

    # READS
    def shape(self):
        """System read of 8 to 64 bytes that ends at a page end or 1 to 3 bytes before one, in beats of a size
        that ends it exactly there."""
        rng = self.rng
        before = rng.choice((0, 0, 0, 1, 2, 3))
        end = (rng.randrange(PAGES) + 1) * PAGE - before
        size = rng.choice([s for s in range(4) if end % (1 << s) == 0])
        length = rng.randint(8, 64)
        return end - length, length, size

    async def read(self, port, address, length, size, pause, timeout=False, silent=False, resume=False, after=1,
                   either=False, resume_plan=None):
        """One read with the pause plan set for it. Returns a description of what went wrong, or None.

        The device pauses ``pause`` beats once ``after`` data beats of each read burst are out. With ``resume``
        the first burst meets a pause of FIRST_PAUSE beats, and only a resume meets ``pause``, the pause plan
        ``resume_plan`` or the silent device. The read must then time out exactly when its first burst ended
        short. With ``either`` the read may end in OKAY or in a timeout."""
        env, device = self.env, self.device
        device.pause_plan = [(1, FIRST_PAUSE) if resume else (after, pause)] if pause or resume else None
        device.no_rwds = silent and not resume
        self.bench.model.rwds_fault[0] = timeout or resume or either
        errors = len(self.sb.errors)
        mark = env.snapshot()
        monitored = len(self.sb.phy_bursts[0])
        master = env.sys if port == "sys" else env.xip
        event = master.init_read(address, length, arid=self.reads % 8, burst=AxiBurstType.INCR, size=size)
        if resume:
            timeout = await self.after_first_burst(address + length, resume_plan or [(1, pause)], silent)
        await event.wait()
        result = event.data
        await self.bench.drain()
        if port == "xip":
            await self.settle()
        device.pause_plan = None
        device.no_rwds = False
        self.bench.model.rwds_fault[0] = False
        self.reads += 1
        self.last_resp = result.resp

        recorded = env.since(mark)[0]["bursts"]
        bursts = [b for b in recorded if b["kind"] == "read"]
        self.last_bursts = bursts
        for burst in bursts:
            self.longest_low = max(self.longest_low, burst["low_cycles"])
        err = await env.read_reg("ERR")
        if err:
            await env.write_reg("ERR", err)
        timed_out = err >> rm.ERR_TIMEOUT_LSB & 3
        plan = None if silent else resume_plan or [(after, pause)]
        faults = self.check_bursts(self.sb.phy_bursts[0][monitored:], recorded, plan,
                                   self.pieces(port, address, length), timed_out)
        what = (f"{port} read of {length} bytes at {address:#x} in beats of {1 << size}, "
                f"{-(address + length) % PAGE} bytes before a page end, "
                f"{f'pause of {FIRST_PAUSE} beats, then in its resumes ' if resume else ''}"
                f"{'no RWDS' if silent else f'pause plan {plan}'}")
        for fault in faults:
            self.burst_faults.append(f"{what}: {fault}")
            self.dut._log.error("%s: %s", what, fault)
        if faults:
            self.dut._log.info("bursts (byte, data periods, bytes read, held, CS# low cycles) %s",
                               [(hex(2 * b["word_addr"]), b["data_periods"], b["bytes_read"], b["held"],
                                 b["low_cycles"]) for b in bursts])
        problems = []
        if len(self.sb.errors) > errors:
            problems.append(self.sb.errors[errors].partition(": ")[2])
            self.claimed.update(range(errors, len(self.sb.errors)))
        if either:
            timeout = result.resp == AxiResp.SLVERR
        if timeout:
            if result.resp != AxiResp.SLVERR:
                problems.append(f"{AxiResp(result.resp).name} where a timeout must end it in SLVERR")
            if timed_out != 1:
                problems.append(f"ERR {err:#x} where ERR.TIMEOUT must be 1 for channel 0 alone")
        else:
            if result.resp != AxiResp.OKAY:
                problems.append(AxiResp(result.resp).name)
            if timed_out:
                problems.append(f"ERR.TIMEOUT {timed_out:#x}")
        if not problems:
            return None
        shown = [(2 * b["word_addr"], b["data_periods"], b["bytes_read"], b["low_cycles"]) for b in bursts]
        text = f"{what}: {', '.join(problems)}, bursts (byte, data periods, bytes read, CS# low cycles) {shown}"
        self.failures.append(text)
        self.dut._log.error(text)
        return text

    async def settle(self, quiet=200):
        """Wait for channel 0 to stay idle for ``quiet`` cycles, so that the rest of a line fill and the
        prefetches behind an XIP read fall to that read."""
        phy, still = self.env.phy[0], 0
        while still < quiet:
            await ClockCycles(self.dut.clk, 8)
            still = still + 8 if phy.idle() else 0

    async def after_first_burst(self, end, plan, silent):
        """Give the device its pause plan or no RWDS once the read's first burst has ended, when that burst left
        a byte owed. Returns whether it did."""
        bursts = self.env.phy[0].bursts
        seen = len(bursts)
        await self.env.wait_for(lambda: any(b["kind"] == "read" for b in bursts[seen:]), limit=5_000)
        first = next(b for b in bursts[seen:] if b["kind"] == "read")
        if 2 * first["word_addr"] + first["bytes_read"] >= end:
            return False
        self.resumed += 1
        self.device.pause_plan = None if silent else plan
        self.device.no_rwds = silent
        return True

    async def resume_reads(self, count, silent=False, plan=None, lengths=(8, 16)):
        """Reads at a page end whose resumes meet a pause of TIMEOUT words or more, the pause plan ``plan``, or a
        silent device."""
        for _ in range(count):
            length = self.rng.randint(*lengths)
            end = (self.rng.randrange(PAGES) + 1) * PAGE
            await self.read("sys", end - length, length, 0, self.rng.randint(*LONG_PAUSES), silent=silent,
                            resume=True, resume_plan=plan)

    async def random_reads(self, count, pauses=SHORT_PAUSES, timeout=False):
        for _ in range(count):
            await self.read("sys", *self.shape(), self.rng.randint(*pauses), timeout=timeout)

    async def fetches(self, count, pauses=SHORT_PAUSES):
        """XIP reads of the last 8 to 64 bytes of pages that XIP has not read yet."""
        for _ in range(count):
            page = self.xip_pages.pop()
            length = 8 * self.rng.randint(1, 8)
            await self.read("xip", (page + 1) * PAGE - length, length, 3, self.rng.randint(*pauses))

    # RESUME RULE
    def limits(self):
        cfg = self.env.cs_cfg[0]
        return Limits(period=2 * (1 + cfg.ck_div), lat=cfg.lat, cs_max=cfg.cs_max, timeout=cfg.timeout,
                      page_lg=cfg.page_lg, rx_delay=self.env.phy[0].rx_delay)

    def reference(self, address, length, after, pause):
        return PageEndReference(self.limits(), after, pause).run(address, length)

    def pieces(self, port, address, length):
        """Device byte ranges of the pieces of a read in the order they run. An XIP miss fills its line from
        the critical word to the line end and then from the line base."""
        reference = PageEndReference(self.limits(), 0, 0)
        if port == "sys":
            return reference.pieces(address, address + length)
        line = address & -XIP_LINE
        critical = address & ~7
        return reference.pieces(critical, line + XIP_LINE) + reference.pieces(line, critical)

    # END CHECKS
    def check_bursts(self, monitored, recorded, plan, pieces, timed_out):
        """Resume starts, held periods and bytes past a page end in the bursts of one read, from the monitor's
        period cycles and the PHY model's burst records.

        A burst that follows a burst which left its piece short is a resume. It starts at the lead, G bytes
        before the page end, when its first missing byte is at or past the lead, and at the word of that byte
        otherwise or when it follows a resume that brought no byte of its piece. Bursts of a line outside the
        read's pieces are prefetch fills, which run as whole lines.

        Only a resume whose clocked words reach the page end may hold, in whole period slots, and only until
        the first period boundary three or more cycles after its last word in flight came back. Its one beat
        past the page end is the second beat of the period whose first beat brings the page's last byte."""
        if [2 * b["word_addr"] for b in recorded if b["kind"] in ("read", "write")] != \
                [b.address for b in monitored if b.kind in ("read", "write")]:
            return ["the monitor and the PHY model saw different bursts"]
        limits = self.limits()
        period = limits.period
        rx_delay = self.env.phy[0].rx_delay
        demand = PieceTrack(pieces, limits)
        lines = {}
        faults = []
        for seen, burst in zip(monitored, recorded):
            start = 2 * (burst["word_addr"] or 0)
            page_end = limits.page_end(start)
            where = f"{burst['kind']} burst from byte {start:#x} at cycle {burst['start']}"
            linear_read = burst["kind"] == "read" and burst["cmd"] & pm.CMD_LINEAR
            resume = False
            if linear_read:
                track = demand
                reach = [(min(low & ~1, limits.page_end(low) - limits.lead), high) for low, high in pieces]
                if not any(low <= start <= high for low, high in reach):
                    line = start & -XIP_LINE
                    track = lines.setdefault(line, PieceTrack(PageEndReference(limits, 0, 0).pieces(
                        line, line + XIP_LINE), limits))
                kind, fault = track.take(start, timed_out)
                if fault:
                    faults.append(f"{where}: {fault}")
                if kind:
                    resume = True
                    self.resume_kinds[kind] += 1
                track.close(start, burst["bytes_read"])

            # BYTES PAST THE PAGE
            if linear_read and burst["bytes_read"]:
                past = start + burst["bytes_read"] - page_end
                if past > 0:
                    self.past_page += 1
                rising = False
                if plan is not None:
                    last = page_end - 1 - start
                    rising = (last + sum(beats for after, beats in plan if after <= last)) % 2 == 0
                if past > 1 or past == 1 and not (resume and rising):
                    faults.append(f"{where} reads {past} bytes past its page end"
                                  f"{'' if resume else ' and is no resume'}, pause plan {plan}")

            # HELD PERIODS
            edges = seen.period_cycles + [seen.t_high]
            for index in range(1, len(edges)):
                last = edges[index - 1]
                held = edges[index] - last - period
                if held <= 0:
                    continue
                self.holds += held // period
                clocked = index - (burst["data_start"] or len(edges))
                boundary = last + period * -(-(rx_delay + 3) // period)
                if held % period:
                    faults.append(f"{where} holds CK for {held} cycles after period {index - 1}, "
                                  f"no whole number of {period}-cycle slots")
                elif not resume or clocked <= 0 or start + 2 * clocked < page_end:
                    faults.append(f"{where} holds CK for {held} cycles after period {index - 1}, "
                                  f"{'before its clocked words reach the page end' if resume else 'and is no resume'}")
                elif edges[index] > boundary:
                    faults.append(f"{where} holds CK for {held} cycles after period {index - 1}, "
                                  f"{edges[index] - boundary} cycles past the first period boundary 3 cycles "
                                  f"after its last word came back")
        return faults

    def finish(self, count_failures=True):
        self.sb.final_check()
        checks = Checks()
        if count_failures:
            checks.expect(not self.failures, "reads",
                          lambda: f"{len(self.failures)} of {self.reads} reads failed, first: {self.failures[0]}")
        faults = self.burst_faults
        checks.expect(not faults, "bursts", lambda: f"{len(faults)} burst faults, first: {faults[0]}")
        checks.run("models", self.env.check_models)
        rest = [e for k, e in enumerate(self.sb.errors) if k not in self.claimed]
        checks.expect(not rest, "scoreboard", lambda: f"{len(rest)} errors, first: {rest[0]}")
        kinds = self.resume_kinds
        self.dut._log.info("%d reads, %d held periods, %d bursts with a byte past the page end, %d resumes at their "
                           "lead, %d at their first missing byte after a resume with no byte and %d others, longest "
                           "CS# low %d cycles", self.reads, self.holds, self.past_page, kinds["lead"],
                           kinds["no lead"], kinds["resume"], self.longest_low)
        checks.finish()


async def paused_reads(dut, case, fields, reads=40, fetches=4, watchdog=400_000):
    """``reads`` system reads and ``fetches`` XIP reads with CS0 set to ``fields``."""
    run = PageEndRun(dut, case)
    await run.start(watchdog, **fields)
    await run.preload()
    await run.random_reads(reads)
    await run.fetches(fetches)
    run.finish()


@cocotb.test()
async def top_page_end_customer(dut):
    """One beat of 8 bytes read from the last 8 bytes of a page, with a pause of 3 beats after the first data
    beat: OKAY with its data."""
    run = PageEndRun(dut, "customer", rx_delay=10)
    await run.start(40_000, **CUSTOMER)
    await run.preload()
    await run.read("sys", 0x9F8, 8, 3, 3)
    run.finish()


@cocotb.test()
async def top_page_end_half(dut):
    """Reads ending at or just before a page end with pauses of 1 to 16 beats, fixed latency 6 at clk/2."""
    await paused_reads(dut, "half", CUSTOMER)


@cocotb.test()
async def top_page_end_half_limit(dut):
    """The same at a CS# limit of 80 cycles, 23 data periods."""
    await paused_reads(dut, "half limit", dict(CUSTOMER, cs_max=80))


@cocotb.test()
async def top_page_end_quarter(dut):
    """The same at clk/4."""
    await paused_reads(dut, "quarter", dict(CUSTOMER, ck_div=1), watchdog=600_000)


@cocotb.test()
async def top_page_end_quarter_limit(dut):
    """The same at clk/4 and a CS# limit of 160 cycles, 23 data periods."""
    await paused_reads(dut, "quarter limit", dict(CUSTOMER, ck_div=1, cs_max=160), watchdog=600_000)


@cocotb.test()
async def top_page_end_variable(dut):
    """The same in variable latency 6, with refresh collisions."""
    await paused_reads(dut, "variable", dict(CUSTOMER, var_lat=1))


@cocotb.test()
async def top_page_end_variable_limit(dut):
    """The same in variable latency 4 and a CS# limit of 70 cycles, 22 data periods."""
    await paused_reads(dut, "variable limit", dict(CUSTOMER, var_lat=1, lat=4, cs_max=70))


@cocotb.test()
async def top_page_end_timeout(dut):
    """Pauses of TIMEOUT words and more after the first data beat, and a device that never drives RWDS, at a
    page end: SLVERR and ERR.TIMEOUT, and the device serves the next read. Also where only the resumes meet
    them, at the reset CS# limit and at 80 cycles, where the count passes from one cut resume to the next."""
    run = PageEndRun(dut, "timeout")
    await run.start(300_000, **CUSTOMER)
    await run.env.write_reg("CTRL", 0)  # no prefetch fill that could time out on its own
    await run.preload()
    await run.random_reads(8, pauses=LONG_PAUSES, timeout=True)
    for _ in range(3):
        await run.read("sys", *run.shape(), 0, timeout=True, silent=True)
    await run.resume_reads(6)
    await run.resume_reads(4, silent=True)
    await run.random_reads(4)
    await run.configure(**dict(CUSTOMER, cs_max=80))
    await run.resume_reads(4, silent=True)
    await run.configure(**CUSTOMER)
    await run.random_reads(2)
    dut._log.info("%d reads met the long pause or the silent device in their resumes", run.resumed)
    assert run.resumed >= 8, f"only {run.resumed} reads resumed after their first burst, so the case was not built"
    run.finish()


@cocotb.test()
async def top_page_end_lead_count(dut):
    """Resumes that start at their lead and whose device pauses 14 beats after the lead's first byte and 16
    more after its third. The lead bytes in between leave the timeout count, so the 13 words without a byte
    end the read in SLVERR and ERR.TIMEOUT."""
    run = PageEndRun(dut, "lead count")
    await run.start(200_000, **CUSTOMER)
    await run.env.write_reg("CTRL", 0)
    await run.preload()
    await run.resume_reads(6, plan=[(1, 14), (3, 16)], lengths=(8, 8))
    dut._log.info("%d reads met the two pauses in their resumes", run.resumed)
    assert run.resumed >= 4, f"only {run.resumed} reads resumed after their first burst, so the case was not built"
    run.finish()
    assert run.resume_kinds["lead"] >= run.resumed, "a resume did not start at its lead, so the case was not built"

@cocotb.test()
async def top_page_end_short_customer(dut):
    """Three beats of 8 bytes read up to the page end 0xDFF at CS_MAX 66, with a pause of 18 beats after the
    first data beat of every burst: OKAY with its data. The resume starts at its lead and clocks through the
    pause within the limit."""
    run = PageEndRun(dut, "short customer", rx_delay=10)
    await run.start(60_000, **SHORT_LIMIT)
    await run.preload()
    outcome = run.reference(0xDE8, 24, 1, 18)
    assert outcome.promised, f"the reference does not promise the read: {outcome.reason}"
    await run.read("sys", 0xDE8, 24, 3, 18)
    run.finish()
    assert run.resume_kinds["lead"], "no resume started at its lead, so the case was not built"


@cocotb.test()
async def top_page_end_short_sweep(dut):
    """Reads of 8 to 32 bytes up to a page end at CS# limits with D of 12 to 20, at clk/2 and clk/4, with a
    pause of 2 to 22 beats after 1 to 6 data beats of every burst. A read that the resume rule promises ends
    OKAY. Any other read ends OKAY or in a timeout, with its data right in either case."""
    run = PageEndRun(dut, "sweep", rx_delay=10)
    rng = run.rng
    await run.start(2_000_000, **SHORT_LIMIT)
    await run.preload()
    tally = {}
    for ck_div in (0, 1):
        period = 2 << ck_div
        for data_limit in SWEEP_LIMITS:
            cs_max = (data_limit + rm.CA_PERIODS_MAX + 2 * CUSTOMER["lat"] + rm.TAIL_PERIODS) * period
            cs_max += rng.randrange(period)
            await run.configure(**dict(SHORT_LIMIT, ck_div=ck_div, cs_max=cs_max))
            assert run.limits().data_limit == data_limit
            for _ in range(SWEEP_READS):
                length = rng.randint(8, 32)
                address = (rng.randrange(PAGES) + 1) * PAGE - length
                after = rng.randint(*SWEEP_AFTER)
                pause = rng.randint(*SWEEP_PAUSES)
                outcome = run.reference(address, length, after, pause)
                failed = await run.read("sys", address, length, rng.randrange(4), pause, after=after,
                                        either=not outcome.promised)
                okay = run.last_resp == AxiResp.OKAY
                dut._log.info("sweep read K %d D %d at %#x of %d bytes, pause %d after %d: %s, %s, bursts %s", period,
                              data_limit, address, length, pause, after,
                              "promised" if outcome.promised else "not promised", "OKAY" if okay else "timeout",
                              [(hex(2 * b["word_addr"]), b["data_periods"], b["bytes_read"], b["held"])
                               for b in run.last_bursts])
                key = ("promised" if outcome.promised else "not promised", "okay" if okay else "timeout")
                tally[key] = tally.get(key, 0) + 1
                if outcome.timed_out is None:
                    tally["reference undecided"] = tally.get("reference undecided", 0) + 1
                elif not failed and okay == outcome.timed_out:
                    tally["reference disagrees"] = tally.get("reference disagrees", 0) + 1
                    dut._log.info("reference %s a read of %d bytes at %#x with a pause of %d beats after %d at "
                                  "clk/%d and CS_MAX %d, the read ended %s", "times out" if outcome.timed_out
                                  else "completes", length, address, pause, after, period, cs_max,
                                  "OKAY" if okay else "in a timeout")
    promised = tally.get(("promised", "okay"), 0) + tally.get(("promised", "timeout"), 0)
    dut._log.info("%d reads promised, %d of them OKAY; %d not promised, %d of them OKAY and %d timed out; the "
                  "reference disagrees on %d outcomes and leaves %d open", promised,
                  tally.get(("promised", "okay"), 0), run.reads - promised, tally.get(("not promised", "okay"), 0),
                  tally.get(("not promised", "timeout"), 0), tally.get("reference disagrees", 0),
                  tally.get("reference undecided", 0))
    run.finish()
    leads = run.resume_kinds["lead"]
    assert promised and leads, f"{promised} reads promised and {leads} resumes at their lead, so the sweep did not " \
        "reach the case"
