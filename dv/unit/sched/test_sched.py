"""Unit tests of the channel scheduler against its reference model."""
import collections
import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

import sched_model as sm
from sched_model import CsConfig, SchedModel, check

CLK_NS = 4
QUEUE_DEPTH = 8
DEFAULT_WATCHDOG = 60000
CHAIN_WAIT_MAX = 20  # cycles a chainable piece may wait during an open burst


def test_seed():
    return int(os.environ.get("COCOTB_RANDOM_SEED", "1"))


class Request:
    def __init__(self, write, addr, length, cs=0, wrap_lg=0, src=sm.SRC_SYS, tag=0, name=None):
        self.write = write
        self.addr = addr
        self.length = length  # bytes minus one
        self.cs = cs
        self.wrap_lg = wrap_lg
        self.src = src
        self.tag = tag
        self.name = name
        self.entry = None
        self.enq_cycle = None


def rd(addr, count, **kw):
    return Request(False, addr, count - 1, **kw)


def wr(addr, count, **kw):
    return Request(True, addr, count - 1, **kw)


class Tb:
    def __init__(self, dut, seed, cfg=None):
        self.dut = dut
        self.rng = random.Random(seed)
        self.cfg = cfg or [CsConfig(), CsConfig()]
        self.cycle = 0
        self.watchdog = DEFAULT_WATCHDOG
        # knobs
        self.ready_prob = 0.8
        self.enq_prob = 1.0
        self.hold_open = 0  # extra cycles a burst stays open for chaining
        self.gap = 2  # CS# high cycles between bursts
        self.drain_delay = (2, 20)  # read-buffer words come back this long after completion
        self.cpl_delay = (2, 6)
        self.status_fn = None
        self.cut_prob = 0.0
        self.timeout_prob = 0.0
        self.accept_ops = True
        self.ready_fn = None  # overrides the random ready of the sequencer model
        self.early_close = 0  # sq_burst_open falls this many cycles before the burst ends
        self.eager = False  # takes an unchained op while sq_burst_open has been high for a cycle or more
        self.release = False
        self.hold = 0  # driven on sc_hold
        self.block = 0  # driven on sc_block
        self.reset_state()

    def reset_state(self):
        self.model = SchedModel(self.cfg)
        self.pending_enq = collections.deque()
        self.pending_mt = collections.deque()
        self.mt_expect = collections.deque()
        self.burst_open = False
        self.burst_start = 0
        self.burst_end = 0
        self.prev_shown_end = 0  # an eager hand-off leaves the older burst shown open until here
        self.burst_mark = None  # status forced on later ops of a cut burst
        self.gap_left = 0
        self.cpl_queue = collections.deque()  # [ready cycle, status, bytes, words]
        self.rb_free = 128
        self.rb_returns = []
        self.rb_recent = collections.deque([128], maxlen=64)
        self.ops = []
        self.requests = []
        self.faults = 0
        self.chain_wait = 0
        self.stops_seen = (0, 0)  # hold and block as registered by the scheduler
        self.shown_prev = False  # an op was shown and not taken in the previous cycle

    # SETUP
    def drive_cfg(self):
        dut, cfg = self.dut, self.cfg

        def pack(field, width):
            return sum(getattr(c, field) << (width * k) for k, c in enumerate(cfg))

        dut.cfg_lat.value = pack("lat", 5)
        dut.cfg_wrap_mode.value = pack("wrap_mode", 1)
        dut.cfg_wrap_lg.value = pack("wrap_lg", 3)
        dut.cfg_ck_div.value = pack("ck_div", 1)
        dut.cfg_page_lg.value = pack("page_lg", 4)
        dut.cfg_cs_max.value = pack("cs_max", 12)

    def set_priority(self, age, wmark):
        self.dut.cfg_wr_age.value = age
        self.dut.cfg_wr_wmark.value = wmark

    def idle_inputs(self):
        dut = self.dut
        for name in ("enq_valid", "enq_write", "enq_src", "enq_tag", "enq_cs", "enq_addr",
                     "enq_len", "enq_wrap_lg", "sq_op_ready", "sq_burst_open", "rp_cpl_valid",
                     "rp_cpl_status", "rp_cpl_bytes", "mt_valid", "mt_kind", "mt_cs", "mt_tmpl",
                     "mt_addr", "mt_len", "mt_dest", "mt_strobe", "mt_deskew", "sc_hold", "sc_block"):
            getattr(dut, name).value = 0
        dut.sq_idle.value = 1
        dut.rb_free.value = self.rb_free

    async def start(self, age=4, wmark=0):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, CLK_NS, unit="ns").start())
        self.drive_cfg()
        self.set_priority(age, wmark)
        self.idle_inputs()
        dut.rst_n.value = 0
        for _ in range(4):
            await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1

    async def reset_now(self, cycles=3):
        """Assert reset; the next tick releases it and drives its requests in that same cycle."""
        dut = self.dut
        dut.rst_n.value = 0
        self.reset_state()
        self.idle_inputs()
        for _ in range(cycles):
            await FallingEdge(dut.clk)
        self.release = True

    # STIMULUS
    def add(self, *reqs):
        for r in reqs:
            self.pending_enq.append(r)
            self.requests.append(r)
        return reqs

    def add_mt(self, kind, cs=0, tmpl=8, addr=0, length=1, dest=sm.DEST_CMP):
        self.pending_mt.append(dict(kind=kind, cs=cs, tmpl=tmpl, addr=addr, len=length, dest=dest,
                                    strobe=0x5A, deskew=0x1234567890))

    # SEQUENCER AND READ PATH MODEL
    @staticmethod
    def data_cycles(addr, n):
        return (n + (addr & 1) + 1) // 2 * 2

    def default_status(self, op, entry):
        r = self.rng.random()
        n = op["len"] + 1
        if r < self.timeout_prob:
            return sm.CPL_TIMEOUT, 0
        if r < self.timeout_prob + self.cut_prob:
            return sm.CPL_CUT, self.rng.randrange(n)
        return sm.CPL_OK, n

    def on_fire(self, op):
        rb_now = self.rb_free
        entry = self.model.on_op(op, rb_now, list(self.rb_recent), self.open_shown())
        op["entry"] = entry
        op["cycle"] = self.cycle
        self.ops.append(op)
        kind = op["kind"]
        n = op["len"] + 1
        if op["rsv"]:
            self.rb_free -= op["rsv"]
        cfgcs = self.cfg[op["cs"]]
        if kind == sm.SKIP:
            self.cpl_queue.append([self.cycle + 3, sm.CPL_OK, n, op["rsv"]])
            self.gap_left = self.gap
            return
        if op["chain"]:
            check(self.cycle >= self.prev_shown_end, f"cycle {self.cycle}: chained op joins the burst "
                                                     f"before the last unchained op")
            self.burst_end += self.data_cycles(op["addr"], n)
        else:
            if self.open_current():
                self.prev_shown_end = self.burst_end - self.early_close
            # an op taken early starts when the running burst has ended
            start = self.burst_end + self.gap if self.burst_open else self.cycle
            overhead = (3 + 2 * cfgcs.lat) * 2
            self.burst_open = True
            self.burst_mark = None
            self.burst_start = start
            self.burst_end = start + overhead + self.data_cycles(op["addr"], n) + self.hold_open
            if kind in (sm.REG, sm.WAKE):
                self.burst_end = start + 8
        if kind in (sm.RD, sm.PAT):
            if self.burst_mark is not None:
                status, nbytes = sm.CPL_CUT, 0
            elif kind == sm.PAT:
                status, nbytes = sm.CPL_OK, n
            else:
                fn = self.status_fn or self.default_status
                status, nbytes = fn(op, entry)
                if status == sm.CPL_OK:
                    nbytes = n
            if status != sm.CPL_OK:
                self.burst_mark = status
                self.faults += 1
            ready = self.burst_end if status != sm.CPL_OK else self.burst_end - self.hold_open
            self.cpl_queue.append([ready + self.rng.randint(*self.cpl_delay), status, nbytes,
                                   op["rsv"]])

    def open_current(self):
        """The burst of the last unchained op is running and shown open."""
        return (self.burst_open and self.burst_start <= self.cycle
                and self.cycle < self.burst_end - self.early_close)

    def open_shown(self):
        """The burst as sq_burst_open shows it."""
        return self.open_current() or self.cycle < self.prev_shown_end

    def seq_ready(self, op):
        if not self.accept_ops:
            return False
        if op["chain"]:
            ok = self.open_shown() and self.cycle < self.burst_end - 2
        elif self.early_close:
            shown_before = self.open_shown() and self.cycle > self.burst_start
            ok = ((not self.open_shown() or (self.eager and shown_before))
                  and self.burst_start <= self.cycle and self.gap_left == 0)
        else:
            ok = not self.burst_open and self.gap_left == 0
        if ok and self.ready_fn is not None:
            return self.ready_fn(op)
        return ok and self.rng.random() < self.ready_prob

    def step_burst(self):
        if self.burst_open and self.cycle >= self.burst_end:
            self.burst_open = False
            self.gap_left = self.gap
        elif not self.burst_open and self.gap_left:
            self.gap_left -= 1

    def watch_chain(self, offered):
        """Fail when the model allows a chained piece for a long stretch of an open burst and none is offered."""
        b = self.model.burst
        window = (self.open_current() and b is not None and not b.maint
                  and self.cycle < self.burst_end - 2 and not offered)
        if window and self.model.chain_allowed(b.write):
            if not b.write:
                entry = self.model.pending(False)[0]
                if len(self.model.outstanding) >= 7:
                    window = False
                elif entry.dest() == sm.DEST_RBUF and self.rb_free == 0:
                    window = False
        else:
            window = False
        self.chain_wait = self.chain_wait + 1 if window else 0
        check(self.chain_wait < CHAIN_WAIT_MAX, f"cycle {self.cycle}: no chained piece offered for "
                                                f"{self.chain_wait} cycles though the burst allows one")

    # ONE CYCLE
    def read_op(self):
        dut = self.dut
        return dict(kind=int(dut.sc_op_kind.value), chain=int(dut.sc_op_chain.value),
                    cs=int(dut.sc_op_cs.value), tmpl=int(dut.sc_op_tmpl.value),
                    addr=int(dut.sc_op_addr.value), len=int(dut.sc_op_len.value),
                    dest=int(dut.sc_op_dest.value), tag=int(dut.sc_op_tag.value),
                    first=int(dut.sc_op_first.value), last=int(dut.sc_op_last.value),
                    rsv=int(dut.sc_op_rsv.value), strobe=int(dut.sc_op_strobe.value),
                    deskew=int(dut.sc_op_deskew.value))

    async def tick(self):
        dut = self.dut
        await FallingEdge(dut.clk)
        self.cycle += 1
        if self.release:
            dut.rst_n.value = 1
            self.release = False
            self.release_cycle = self.cycle
        check(self.cycle < self.watchdog, f"watchdog: {self.cycle} cycles, queue {self.model.queue}")
        self.step_burst()

        # traffic stops, seen one cycle after they are driven
        self.model.set_stops(*self.stops_seen)
        dut.sc_hold.value = self.hold
        dut.sc_block.value = self.block
        self.stops_seen = (self.hold, self.block)

        # read buffer space, counting every event up to the previous edge
        dut.rb_free.value = self.rb_free
        self.rb_recent.append(self.rb_free)

        # enqueue
        enq_fire = False
        if self.pending_enq and self.rng.random() < self.enq_prob:
            r = self.pending_enq[0]
            dut.enq_valid.value = 1
            dut.enq_write.value = int(r.write)
            dut.enq_src.value = r.src
            dut.enq_tag.value = r.tag
            dut.enq_cs.value = r.cs
            dut.enq_addr.value = r.addr
            dut.enq_len.value = r.length
            dut.enq_wrap_lg.value = r.wrap_lg
            if int(dut.enq_ready.value):
                enq_fire = True
        else:
            dut.enq_valid.value = 0

        # maintenance request
        if self.pending_mt:
            m = self.pending_mt[0]
            dut.mt_valid.value = 1
            dut.mt_kind.value = m["kind"]
            dut.mt_cs.value = m["cs"]
            dut.mt_tmpl.value = m["tmpl"]
            dut.mt_addr.value = m["addr"]
            dut.mt_len.value = m["len"]
            dut.mt_dest.value = m["dest"]
            dut.mt_strobe.value = m["strobe"]
            dut.mt_deskew.value = m["deskew"]
            if int(dut.mt_ready.value):
                check(not self.open_shown(), "mt_ready while a burst is open")
                self.mt_expect.append(self.pending_mt.popleft())
        else:
            dut.mt_valid.value = 0

        # op handshake
        fire_op = None
        ready = 0
        offered_chain = bool(int(dut.sc_op_valid.value)) and bool(int(dut.sc_op_chain.value))
        self.watch_chain(offered_chain)
        shown = bool(int(dut.sc_op_valid.value))
        if shown:
            op = self.read_op()
            op["shown_before"] = self.shown_prev
            ready = int(self.seq_ready(op))
            if ready:
                fire_op = op
        dut.sq_op_ready.value = ready
        self.shown_prev = shown and not ready

        # completion
        if self.cpl_queue and self.cpl_queue[0][0] <= self.cycle and not (
                self.cpl_queue[0][1] != sm.CPL_OK and self.burst_open):
            _, status, nbytes, words = self.cpl_queue.popleft()
            dut.rp_cpl_valid.value = 1
            dut.rp_cpl_status.value = status
            dut.rp_cpl_bytes.value = nbytes
            self.model.on_cpl(status, nbytes)
            if words:
                self.rb_returns.append((self.cycle + self.rng.randint(*self.drain_delay), words))
        else:
            dut.rp_cpl_valid.value = 0

        # read buffer space
        back = [w for t, w in self.rb_returns if t <= self.cycle]
        self.rb_returns = [(t, w) for t, w in self.rb_returns if t > self.cycle]
        rsv_valid_expected = fire_op is not None and fire_op["rsv"] != 0
        await Timer(1, unit="ns")
        check(int(dut.sc_rsv_valid.value) == rsv_valid_expected, f"cycle {self.cycle}: sc_rsv_valid")
        if rsv_valid_expected:
            check(int(dut.sc_rsv_words.value) == fire_op["rsv"], f"cycle {self.cycle}: sc_rsv_words")

        if enq_fire:
            r = self.pending_enq.popleft()
            r.entry = self.model.enqueue(r.write, r.src, r.tag, r.cs, r.addr, r.length, r.wrap_lg)
            r.enq_cycle = self.cycle
        if fire_op is not None:
            if self.mt_expect and fire_op["kind"] in (sm.PAT, sm.REG, sm.WAKE):
                m = self.mt_expect.popleft()
                for key in ("kind", "cs", "tmpl", "addr", "len", "dest", "strobe", "deskew"):
                    check(fire_op[key] == m[key], f"maintenance op field {key}")
                fire_op["maint"] = True
            self.on_fire(fire_op)
        self.rb_free += sum(back)
        check(self.rb_free <= 128, "read buffer model over its size")
        dut.sq_burst_open.value = int(self.open_shown())
        dut.sq_idle.value = int(not self.burst_open and self.gap_left == 0 and not self.cpl_queue)

    async def run(self, max_cycles=None, until_idle=True):
        limit = self.cycle + max_cycles if max_cycles else None
        while True:
            await self.tick()
            if limit is not None and self.cycle >= limit:
                return
            if until_idle and self.done():
                for _ in range(4):
                    await self.tick()
                return

    def done(self):
        return (not self.pending_enq and not self.pending_mt and not self.mt_expect
                and self.model.idle() and not self.cpl_queue and not self.burst_open)

    def finish(self):
        dut = self.dut
        check(self.model.idle(), f"entries left: {self.model.queue}")
        check(int(dut.sc_idle.value) == 1, "sc_idle low at the end")
        check(int(dut.sc_free.value) == QUEUE_DEPTH, f"sc_free {int(dut.sc_free.value)} at the end")
        check(int(dut.enq_ready.value) == 1, "enq_ready low at the end")

    # HELPERS FOR DIRECTED CHECKS
    def ops_of(self, req):
        return [op for op in self.ops if op.get("entry") is req.entry]

    def order(self):
        seen = []
        for op in self.ops:
            e = op.get("entry")
            if e is not None and (not seen or seen[-1] is not e):
                seen.append(e)
        return seen


def pieces(tb, req):
    return [(op["addr"], op["len"] + 1) for op in tb.ops_of(req)]


def chains(tb, req):
    return [op["chain"] for op in tb.ops_of(req)]


# TESTS

@cocotb.test()
async def odd_join_no_chain(dut):
    """Single-byte writes at 0x100 and 0x101 and odd-length reads never chain on an odd byte."""
    tb = Tb(dut, test_seed())
    await tb.start()
    tb.hold_open = 40
    tb.ready_prob = 1.0
    tb.accept_ops = False
    w1, w2 = tb.add(wr(0x100, 1), wr(0x101, 1))
    r1, r2 = tb.add(rd(0x200, 3), rd(0x203, 5))
    r3, r4 = tb.add(rd(0x300, 8), rd(0x308, 8))
    w3, w4 = tb.add(wr(0x400, 3), wr(0x403, 2))
    w5, w6 = tb.add(wr(0x500, 6), wr(0x506, 10))
    await tb.run(max_cycles=20, until_idle=False)
    tb.accept_ops = True
    await tb.run()
    tb.finish()
    assert chains(tb, w2) == [0], "write at odd join 0x101 chained"
    assert chains(tb, r2) == [0], "read at odd join 0x203 chained"
    assert chains(tb, w4) == [0], "write at odd join 0x403 chained"
    assert chains(tb, r4) == [1], "read at even join 0x308 did not chain"
    assert chains(tb, w6) == [1], "write at even join 0x506 did not chain"


@cocotb.test()
async def sequential_reads_chain(dut):
    """Sequential 128-byte reads chain into one burst up to the page end."""
    tb = Tb(dut, test_seed())
    await tb.start()
    tb.ready_prob = 1.0
    reads = tb.add(*[rd(0x400 + 128 * k, 128) for k in range(10)])
    await tb.run()
    tb.finish()
    flags = [chains(tb, r)[0] for r in reads]
    assert flags == [0, 1, 1, 1, 1, 1, 1, 1, 0, 1], f"chain flags {flags}"


@cocotb.test()
async def hazard_chain_blocked(dut):
    """R1 running, W2 and overlapping R3 queued: R3 waits for W2 and never chains onto R1."""
    tb = Tb(dut, test_seed())
    await tb.start()
    tb.hold_open = 60
    tb.ready_prob = 1.0
    r1 = tb.add(rd(0x000, 128))[0]
    await tb.run(max_cycles=12, until_idle=False)
    w2, r3 = tb.add(wr(0x080, 128), rd(0x080, 128))
    await tb.run()
    tb.finish()
    order = tb.order()
    assert order.index(w2.entry) < order.index(r3.entry), f"R3 passed W2: {order}"
    assert chains(tb, r3)[0] == 0, "R3 chained past its dependency"

    # a write never passes an older overlapping read
    tb.hold_open = 0
    r4, w5 = tb.add(rd(0x1000, 64), wr(0x1020, 16))
    tb.set_priority(0, 1)
    await tb.run()
    tb.finish()
    order = tb.order()
    assert order.index(r4.entry) < order.index(w5.entry), "write passed an older overlapping read"


@cocotb.test()
async def write_handoff_chain(dut):
    """A write handed over while a read burst runs keeps a later read at its address from chaining."""
    for early, eager in ((0, False), (40, False), (40, True)):
        tb = Tb(dut, test_seed() + early + eager)
        tb.early_close = early
        tb.eager = eager
        if early:
            tb.drive_cfg()
            tb.set_priority(0, 0)
            await tb.reset_now()
        else:
            await tb.start(age=0, wmark=0)
        tb.hold_open = 60
        tb.ready_prob = 1.0
        r1 = tb.add(rd(0x000, 128))[0]
        while not tb.ops_of(r1):
            await tb.tick()
        r1_end = tb.burst_end
        w2 = tb.add(wr(0x080, 128))[0]
        while not tb.ops_of(w2):
            await tb.tick()
        handoff = tb.ops_of(w2)[0]["cycle"]
        w2_window = (tb.burst_start, tb.burst_end - early)
        r3, r4 = tb.add(rd(0x080, 128), rd(0x100, 64))
        await tb.run()
        tb.finish()
        if early:
            assert handoff < r1_end, f"write handed over at {handoff}, after the read burst ended at {r1_end}"
        else:
            assert handoff >= r1_end, f"write handed over at {handoff} inside the read burst ending at {r1_end}"
        assert r3.enq_cycle > handoff
        assert chains(tb, r3)[0] == 0, "read chained past the handed-over write"
        assert chains(tb, r4) == [1], f"read did not chain onto the read before it, {chains(tb, r4)}"
        assert tb.order()[-3:] == [w2.entry, r3.entry, r4.entry], f"order {tb.order()}"
        if eager:
            r3_handoff = tb.ops_of(r3)[0]["cycle"]
            assert w2_window[0] < r3_handoff < w2_window[1], f"read handed over at {r3_handoff}, outside {w2_window}"


@cocotb.test()
async def enqueue_as_blocker_leaves(dut):
    """A read enqueued in the cycle its overlapping write leaves ignores the write's reused slot."""
    tb = Tb(dut, test_seed())
    await tb.start(age=255)
    tb.hold_open = 40
    tb.watchdog = 3000
    w1 = tb.add(wr(0x100, 16))[0]
    same_cycle = []

    def take_write_as_read_lands(op):
        # hand the write over exactly while the read is in its second enqueue stage
        if int(tb.dut.u_table.sc_e2_v_q.value) and not int(tb.dut.u_table.sc_e2_write_q.value):
            same_cycle.append(tb.cycle)
            return True
        return False

    tb.ready_fn = take_write_as_read_lands
    while not int(dut.sc_op_valid.value):
        await tb.tick()
    r2 = tb.add(rd(0x100, 16))[0]
    while not tb.ops_of(w1):
        await tb.tick()
    tb.ready_fn = None
    await tb.tick()
    assert same_cycle == [r2.enq_cycle + 2], f"write left at {same_cycle}, read enqueued at {r2.enq_cycle}"
    free = int(dut.u_table.sc_alloc_q.value)
    assert not tb.ops_of(r2) and free == 0b10, f"slot 0 not free for reuse: alloc {free:#x}"

    # the younger write reuses the slot and waits for the read
    w3 = tb.add(wr(0x108, 16))[0]
    await tb.run()
    tb.finish()
    assert tb.order() == [w1.entry, r2.entry, w3.entry], f"order {tb.order()}"


async def hold_channel(tb, cycles=80):
    """Start a filler read whose burst stays open, so requests queue up behind it."""
    hold, tb.hold_open = tb.hold_open, cycles
    filler = tb.add(rd(0xF000, 8, cs=1))[0]
    while not tb.ops_of(filler):
        await tb.tick()
    tb.hold_open = hold
    return filler


@cocotb.test()
async def promoted_write(dut):
    """A read behind an overlapping write promotes that write ahead of older reads."""
    tb = Tb(dut, test_seed())
    await tb.start(age=255, wmark=0)
    await hold_channel(tb)
    ra, w1, r2 = tb.add(rd(0x2000, 32), wr(0x3000, 32), rd(0x3010, 8))
    await tb.run()
    tb.finish()
    order = tb.order()[1:]
    assert order == [w1.entry, ra.entry, r2.entry], f"order {order}"

    # without a hazard reads go first
    await hold_channel(tb)
    ra, w1, rb = tb.add(rd(0x2000, 32), wr(0x3000, 32), rd(0x4000, 8))
    await tb.run()
    tb.finish()
    order = tb.order()[-3:]
    assert order == [ra.entry, rb.entry, w1.entry], f"order {order}"


@cocotb.test()
async def write_age_and_watermark(dut):
    """Reads keep priority until the oldest write ages out or writes reach the watermark."""
    tb = Tb(dut, test_seed())
    age = 6
    await tb.start(age=age, wmark=0)
    tb.ready_prob = 1.0
    await hold_channel(tb, cycles=20)
    w = tb.add(wr(0x8000, 16))[0]
    for k in range(1, 40):
        tb.add(rd(0x100 * k, 64))
    await tb.run()
    tb.finish()
    reads_before = [op for op in tb.ops if op["kind"] == sm.RD and op["cycle"] < tb.ops_of(w)[0]["cycle"]]
    wait = tb.ops_of(w)[0]["cycle"] - w.enq_cycle
    assert len(reads_before) > 1, "reads lost priority before the write aged"
    assert wait > age * 16, f"write issued after {wait} cycles, before its age limit"
    assert wait < age * 16 + 300, f"write waited {wait} cycles past its age limit"

    # watermark: with three writes queued one goes ahead of the read, then the count is below it
    tb.set_priority(255, 3)
    await hold_channel(tb)
    r0 = tb.add(rd(0x9000, 16))[0]
    ws = tb.add(wr(0xA000, 16), wr(0xA100, 16), wr(0xA200, 16))
    await tb.run()
    tb.finish()
    order = tb.order()[-4:]
    assert order == [ws[0].entry, r0.entry, ws[1].entry, ws[2].entry], f"watermark order {order}"

    # below the watermark the read goes first
    await hold_channel(tb)
    r0 = tb.add(rd(0x9000, 16))[0]
    ws = tb.add(wr(0xA000, 16), wr(0xA100, 16))
    await tb.run()
    tb.finish()
    assert tb.order()[-3] is r0.entry, "read lost priority below the watermark"


@cocotb.test()
async def buffer_word_caps(dut):
    """Unaligned 256-beat writes in 512-byte chunks, unaligned long reads and narrow bursts."""
    tb = Tb(dut, test_seed(), cfg=[CsConfig(page_lg=11, cs_max=4095), CsConfig(page_lg=15, cs_max=4095)])
    await tb.start()
    start = 0x003
    end = 0x7FF
    addr = start
    while addr <= end:
        chunk_end = min(end, (addr | 0x1FF))
        tb.add(wr(addr, chunk_end - addr + 1))
        addr = chunk_end + 1
    r = tb.add(rd(0x003, 2045))[0]
    rn = tb.add(rd(0x4000, 256, cs=1))[0]  # 256 narrow one-byte beats
    r16 = tb.add(rd(0x5001, 2047, cs=1))[0]
    wl = tb.add(wr(0x803, 2045))[0]  # a long write entry meets the 128-word cap itself
    await tb.run()
    tb.finish()
    assert pieces(tb, wl)[0] == (0x803, 1021), pieces(tb, wl)
    for op in tb.ops:
        assert op["rsv"] <= 128
    first = tb.ops_of(r)[0]
    assert first["len"] + 1 == 1021 and first["rsv"] == 128, f"first piece {first}"


@cocotb.test()
async def wrap_chain_rules(dut):
    """INCR then WRAP and WRAP then INCR in wrap mode: no chain into or out of a wrap command."""
    cfg = [CsConfig(wrap_mode=1, wrap_lg=6), CsConfig()]
    tb = Tb(dut, test_seed(), cfg=cfg)
    await tb.start(age=255)
    tb.hold_open = 60
    tb.ready_prob = 1.0
    tb.accept_ops = False
    # a wrap of another size runs as linear pieces and may chain
    i, j = tb.add(rd(0x400, 0x20), rd(0x420, 32, wrap_lg=5))
    a, b = tb.add(rd(0x000, 0x48), rd(0x048, 64, wrap_lg=6, src=sm.SRC_XIP_FILL, tag=3))
    c, d = tb.add(rd(0x140, 64, wrap_lg=6), rd(0x180, 32))
    e, f = tb.add(wr(0x200, 0x48), wr(0x248, 64, wrap_lg=6))
    g, h = tb.add(wr(0x2C0, 64, wrap_lg=6), wr(0x300, 16))
    await tb.run(max_cycles=20, until_idle=False)
    tb.accept_ops = True
    await tb.run()
    tb.finish()
    for req in (b, d, f, h):
        assert chains(tb, req)[0] == 0, f"{req.entry} chained next to a wrap command"
    assert tb.ops_of(b)[0]["tmpl"] == sm.TMPL_WRAP_RD and tb.ops_of(b)[0]["dest"] == sm.DEST_XIP
    assert tb.ops_of(f)[0]["tmpl"] == sm.TMPL_WRAP_WR
    assert chains(tb, j)[0] == 1, "linear-mode wrap did not chain"
    assert tb.ops_of(j)[0]["tmpl"] == sm.TMPL_RD


@cocotb.test()
async def linear_wrap_order(dut):
    """A linear-mode wrap runs both pieces before a contiguous later entry of the same direction."""
    tb = Tb(dut, test_seed())
    await tb.start(age=255)
    tb.hold_open = 60
    tb.ready_prob = 1.0

    # read: 0x020 to 0x03F, then 0x000 to 0x01F, and the read at 0x040 is contiguous with piece 1
    e1, e2 = tb.add(rd(0x020, 64, wrap_lg=6), rd(0x040, 128))
    await tb.run()
    tb.finish()
    assert pieces(tb, e1) == [(0x020, 32), (0x000, 32)], pieces(tb, e1)
    assert chains(tb, e2)[0] == 0, "read chained onto the first piece of a linear wrap"
    assert tb.ops_of(e2)[0]["cycle"] > tb.ops_of(e1)[-1]["cycle"], "read pieces out of order"

    # write version
    w1, w2 = tb.add(wr(0x110, 32, wrap_lg=5), wr(0x120, 64))
    await tb.run()
    tb.finish()
    assert pieces(tb, w1) == [(0x110, 16), (0x100, 16)], pieces(tb, w1)
    assert chains(tb, w2)[0] == 0, "write chained onto the first piece of a linear wrap"
    assert tb.ops_of(w2)[0]["cycle"] > tb.ops_of(w1)[-1]["cycle"], "write pieces out of order"

    # once the wrap's last piece runs, the contiguous read may chain
    e3, e4 = tb.add(rd(0x200, 64, wrap_lg=6), rd(0x240, 64))
    await tb.run()
    tb.finish()
    assert pieces(tb, e3) == [(0x200, 64)] and chains(tb, e4) == [1], (pieces(tb, e3), chains(tb, e4))


@cocotb.test()
async def wrap_split_at_limit(dut):
    """A wrap command split at the CS# limit resumes with wrap commands in wrap order."""
    # 2*(cs_max/2 - (4 + 2*6 + 1)) = 20 bytes per burst
    cfg = [CsConfig(wrap_mode=1, wrap_lg=6, cs_max=54), CsConfig(wrap_mode=0, cs_max=54)]
    tb = Tb(dut, test_seed(), cfg=cfg)
    await tb.start()
    x = tb.add(rd(0x048, 64, wrap_lg=6, src=sm.SRC_XIP_FILL, tag=5))[0]
    y = tb.add(rd(0x0C8, 64, wrap_lg=6, cs=1))[0]  # linear mode: pieces end at the container end
    z = tb.add(wr(0x109, 64, wrap_lg=6))[0]
    await tb.run()
    tb.finish()
    assert pieces(tb, x) == [(0x48, 20), (0x5C, 20), (0x70, 20), (0x44, 4)], pieces(tb, x)
    assert all(op["tmpl"] == sm.TMPL_WRAP_RD for op in tb.ops_of(x))
    assert [op["first"] for op in tb.ops_of(x)] == [1, 0, 0, 0]
    assert [op["last"] for op in tb.ops_of(x)] == [0, 0, 0, 1]
    assert pieces(tb, y) == [(0xC8, 20), (0xDC, 20), (0xF0, 16), (0xC0, 8)], pieces(tb, y)
    assert pieces(tb, z)[0] == (0x109, 19), pieces(tb, z)


@cocotb.test()
async def page_split(dut):
    """Pieces end at page boundaries; chained pieces never cross one."""
    cfg = [CsConfig(page_lg=7), CsConfig(page_lg=9)]
    tb = Tb(dut, test_seed(), cfg=cfg)
    await tb.start()
    tb.hold_open = 50
    a = tb.add(rd(0x070, 64))[0]
    b = tb.add(wr(0x1F0, 0x220, cs=1))[0]
    await tb.run()
    tb.finish()
    assert pieces(tb, a) == [(0x70, 16), (0x80, 48)], pieces(tb, a)
    assert chains(tb, a) == [0, 0]
    assert pieces(tb, b) == [(0x1F0, 16), (0x200, 0x200), (0x400, 16)], pieces(tb, b)


@cocotb.test()
async def cut_and_timeout_slow_clock(dut):
    """clk/4, latency 16, small CS# limit: pieces fit, zero-byte cuts end in a timeout and skips."""
    # 333 cycles at clk/4: 83 periods, 46 data periods, 92 bytes
    cfg = [CsConfig(ck_div=1, lat=16, cs_max=333), CsConfig(ck_div=1, lat=16, cs_max=333)]
    tb = Tb(dut, test_seed(), cfg=cfg)
    await tb.start()
    cuts = collections.Counter()

    def silent_device(op, entry):
        if entry is silent.entry:
            cuts[entry.uid] += 1
            if cuts[entry.uid] < 6:
                return sm.CPL_CUT, 0
            return sm.CPL_TIMEOUT, 0
        return sm.CPL_OK, op["len"] + 1

    tb.status_fn = silent_device
    a = tb.add(rd(0x000, 256))[0]
    silent = tb.add(rd(0x1000, 300))[0]
    b = tb.add(rd(0x2000, 64, src=sm.SRC_XIP_FILL, tag=2))[0]
    await tb.run()
    tb.finish()
    for op in tb.ops:
        assert op["len"] + 1 <= 92, f"piece of {op['len'] + 1} bytes over the CS# limit"
    sops = tb.ops_of(silent)
    kinds = [op["kind"] for op in sops]
    assert kinds[:6] == [sm.RD] * 6 and all(k == sm.SKIP for k in kinds[6:]), kinds
    assert [op["addr"] for op in sops[:6]] == [0x1000] * 6
    assert [op["first"] for op in sops] == [1] + [0] * (len(sops) - 1)
    assert silent.entry.done


@cocotb.test()
async def cut_with_chained_piece(dut):
    """A cut ends the burst, so a chained later piece of the same entry completes with no bytes."""
    tb = Tb(dut, test_seed())
    await tb.start()
    tb.ready_prob = 1.0
    tb.hold_open = 80
    tb.rb_free = 16
    tb.rb_returns.append((tb.cycle + 30, 112))
    first = []

    def cut_first(op, entry):
        if not first:
            first.append(op)
            return sm.CPL_CUT, 50
        return sm.CPL_OK, op["len"] + 1

    tb.status_fn = cut_first
    r = tb.add(rd(0x000, 512))[0]
    await tb.run()
    tb.finish()
    got = pieces(tb, r)
    assert got[:2] == [(0x000, 128), (0x080, 384)] and chains(tb, r)[:2] == [0, 1], (got, chains(tb, r))
    assert got[2][0] == 0x032, f"resumed at 0x{got[2][0]:x}, expected 0x32"


@cocotb.test()
async def random_cuts(dut):
    """Random cut byte counts and timeouts resume at the first byte not received."""
    tb = Tb(dut, test_seed())
    await tb.start()
    tb.cut_prob = 0.25
    tb.timeout_prob = 0.05
    tb.hold_open = 20
    rng = tb.rng
    for k in range(60):
        base = rng.randrange(0, 0x4000) & ~0x3
        count = rng.randint(1, 300)
        tb.add(rd(base, count, cs=rng.randrange(2), tag=k & 15))
    await tb.run()
    tb.finish()


@cocotb.test()
async def maintenance_slot(dut):
    """Maintenance ops take the channel between bursts and never interrupt a chained burst."""
    tb = Tb(dut, test_seed())
    await tb.start()
    tb.hold_open = 30
    tb.add(rd(0x000, 64), rd(0x040, 64), rd(0x080, 64))
    await tb.run(max_cycles=25, until_idle=False)
    tb.add_mt(sm.PAT, cs=1, tmpl=4, addr=0x10, length=15, dest=sm.DEST_CMP)
    tb.add_mt(sm.REG, cs=0, tmpl=8)
    tb.add_mt(sm.WAKE, cs=1, tmpl=0)
    await tb.run()
    tb.finish()
    kinds = [op["kind"] for op in tb.ops]
    assert kinds.count(sm.PAT) == 1 and kinds.count(sm.REG) == 1 and kinds.count(sm.WAKE) == 1


@cocotb.test()
async def random_traffic(dut):
    """Mixed random traffic on both CS with stalls, cuts, timeouts, read-buffer pressure and maintenance."""
    seed = test_seed()
    rng = random.Random(seed * 7 + 3)
    for phase in range(4):
        cfg = [CsConfig(lat=rng.randint(3, 16), wrap_mode=rng.randrange(2), wrap_lg=rng.randint(4, 7),
                        ck_div=rng.randrange(2), page_lg=rng.randint(7, 12),
                        cs_max=rng.choice([300, 600, 1333, 4095])) for _ in range(2)]
        tb = Tb(dut, seed * 31 + phase, cfg=cfg)
        if phase == 0:
            await tb.start(age=rng.randint(0, 20), wmark=rng.randint(0, 8))
        else:
            tb.drive_cfg()
            tb.set_priority(rng.randint(0, 20), rng.randint(0, 8))
            await tb.reset_now()
        tb.ready_prob = rng.choice([0.3, 0.7, 1.0])
        tb.enq_prob = rng.choice([0.2, 0.6, 1.0])
        tb.hold_open = rng.choice([0, 10, 40])
        tb.cut_prob = rng.choice([0.0, 0.1, 0.3])
        tb.timeout_prob = rng.choice([0.0, 0.02])
        tb.drain_delay = rng.choice([(2, 20), (50, 300)])
        stream = None
        for k in range(120):
            cs = rng.randrange(2)
            region = rng.choice([0x0, 0x1000, 0x1100])
            if stream is not None and rng.random() < 0.6:
                # continue a sequential stream, so chaining gets exercised
                write, cs, addr = stream
                count = rng.choice([2, 8, 32, 64, 128, 2 * rng.randint(1, 100)])
                if rng.random() < 0.1:
                    count += 1
                if write:
                    count = min(count, 0x200 - (addr & 0x1FF))
                tb.add(Request(write, addr, count - 1, cs=cs, tag=k & 15))
                stream = (write, cs, addr + count)
            elif rng.random() < 0.2:
                lg = rng.randint(4, 7)
                size = 1 << lg
                addr = region + (rng.randrange(0, 0x400) & ~(size - 1)) + (rng.randrange(size) & ~7)
                src = rng.choice([sm.SRC_SYS, sm.SRC_XIP_FILL, sm.SRC_XIP_PF])
                tb.add(Request(False, addr, size - 1, cs=cs, wrap_lg=lg, src=src, tag=k & 15))
                stream = (False, cs, (addr | (size - 1)) + 1)
            else:
                write = rng.random() < 0.45
                addr = region + rng.randrange(0, 0x400)
                count = rng.choice([1, 2, 3, 8, 16, 64, 128, rng.randint(1, 700)])
                if write:
                    count = min(count, 0x200 - (addr & 0x1FF))
                tb.add(Request(write, addr, count - 1, cs=cs, tag=k & 15,
                               src=sm.SRC_SYS if write else rng.choice([sm.SRC_SYS, sm.SRC_SYS, sm.SRC_XIP_PF])))
                stream = (write, cs, addr + count)
            if rng.random() < 0.03:
                tb.add_mt(rng.choice([sm.PAT, sm.REG, sm.WAKE]), cs=rng.randrange(2), tmpl=rng.randrange(16),
                          addr=rng.randrange(0x100), length=rng.randrange(32))
        await tb.run()
        tb.finish()
        dut._log.info("phase %d: %d ops, %d chained, %d skips, %d cut or timed out", phase, len(tb.ops),
                      sum(op["chain"] for op in tb.ops), sum(op["kind"] == sm.SKIP for op in tb.ops),
                      tb.faults)
        assert sum(op["chain"] for op in tb.ops) > 0 or tb.hold_open == 0, "no chaining in this phase"


@cocotb.test()
async def reset_mid_traffic(dut):
    """Reset with ops in flight, then traffic from the first cycle after reset."""
    tb = Tb(dut, test_seed())
    await tb.start()
    tb.hold_open = 10
    tb.cut_prob = 0.1
    for k in range(16):
        tb.add(rd(0x40 * k, 64), wr(0x2000 + 0x40 * k, 32))
    await tb.run(max_cycles=150, until_idle=False)
    assert tb.ops, "no traffic before the reset"
    await tb.reset_now()
    assert int(dut.sc_op_valid.value) == 0, "op offered in reset"
    assert int(dut.enq_ready.value) == 0 and int(dut.mt_ready.value) == 0, "ready in reset"
    first = tb.add(rd(0x500, 16), wr(0x500, 8), rd(0x500, 16))[0]
    tb.add_mt(sm.REG, cs=1, tmpl=9)
    await tb.run()
    tb.finish()
    assert len(tb.model.completed) == 3
    assert first.enq_cycle <= tb.release_cycle + 1, "request after reset not taken at once"


@cocotb.test()
async def hold_stops_traffic(dut):
    """A hold raised in a chained burst stops new and chained traffic, lets maintenance through, then resumes."""
    tb = Tb(dut, test_seed())
    await tb.start(age=255)
    tb.ready_prob = 1.0
    tb.hold_open = 40
    stream = tb.add(*[rd(0x1000 + 64 * k, 64) for k in range(6)])
    while not any(op["chain"] for op in tb.ops):
        await tb.tick()
    tb.hold = 1
    await tb.tick()
    held_from = len(tb.ops)
    issued = [r.entry.issued if r.entry else 0 for r in stream]
    late = tb.add(wr(0x3000, 32), rd(0x4000, 16, cs=1))
    tb.add_mt(sm.REG, cs=0, tmpl=8)
    tb.add_mt(sm.PAT, cs=1, tmpl=4, addr=0x20, length=15)
    await tb.run(max_cycles=400, until_idle=False)

    stuck = tb.model.stuck()
    during = tb.ops[held_from:]
    traffic = [op for op in during if not op.get("maint")]
    assert [op["kind"] for op in during if op.get("maint")] == [sm.REG, sm.PAT], f"ops during the hold {during}"
    assert len(traffic) <= 1 and not any(op["chain"] for op in traffic), f"traffic during the hold {traffic}"
    assert all(r.entry in stuck for r in late), f"model expects {stuck} to wait"
    assert any(r.entry in stuck for r in stream), "the stream had ended before the hold"
    assert all(not tb.ops_of(r) for r in late), "traffic queued during the hold started"
    moved = [k for k, r in enumerate(stream) if (r.entry.issued if r.entry else 0) != issued[k]]
    assert len(moved) == len(traffic), f"entries moved during the hold: {moved}"

    tb.hold = 0
    await tb.run()
    tb.finish()
    assert all(r.entry.done for r in stream + late)


@cocotb.test()
async def offered_op_taken_in_hold(dut):
    """An op offered before a hold stays offered and is taken during the hold; nothing else starts until it ends."""
    tb = Tb(dut, test_seed())
    await tb.start()
    tb.ready_prob = 1.0
    tb.accept_ops = False
    first, second = tb.add(rd(0x600, 16), rd(0x700, 16))
    while not int(dut.sc_op_valid.value):
        await tb.tick()
    offered = tb.read_op()
    tb.hold = 1
    for _ in range(6):
        await tb.tick()
    assert int(dut.sc_op_valid.value) and tb.read_op()["addr"] == offered["addr"], "offer withdrawn by the hold"
    held_from = len(tb.ops)
    tb.accept_ops = True
    await tb.run(max_cycles=200, until_idle=False)

    during = tb.ops[held_from:]
    assert [op["addr"] for op in during] == [offered["addr"]], f"ops during the hold {during}"
    waiting = second if offered["addr"] == 0x600 else first
    assert waiting.entry in tb.model.stuck() and not tb.ops_of(waiting), "a new op started during the hold"

    tb.hold = 0
    await tb.run()
    tb.finish()
    assert first.entry.done and second.entry.done


@cocotb.test()
async def block_one_cs(dut):
    """With CS0 blocked its entries and those queued behind them wait, the rest run, and CS0 resumes on release."""
    tb = Tb(dut, test_seed())
    await tb.start(age=255)
    tb.ready_prob = 1.0
    tb.block = 0b01
    await tb.tick()
    reqs = tb.add(wr(0x100, 64, cs=1, name="w_cs1"), rd(0x200, 32, cs=0, name="r_cs0"),
                  rd(0x300, 32, cs=1, name="r_cs1_behind"), wr(0x140, 16, cs=1, name="w_cs1_second"),
                  wr(0x400, 16, cs=0, name="w_cs0"), wr(0x500, 16, cs=1, name="w_cs1_behind"),
                  rd(0x180, 8, cs=1, name="r_cs1_behind_2"))
    tb.add_mt(sm.REG, cs=0, tmpl=8)
    while tb.pending_enq:
        await tb.tick()
    stuck = tb.model.stuck()
    await tb.run(max_cycles=600, until_idle=False)

    for r in reqs:
        if r.entry in stuck:
            assert not tb.ops_of(r), f"{r.name} started while blocked"
        else:
            assert r.entry.done, f"{r.name} did not finish while CS0 was blocked"
    assert [r.name for r in reqs if r.entry in stuck] == ["r_cs0", "r_cs1_behind", "w_cs0", "w_cs1_behind",
                                                          "r_cs1_behind_2"], f"model stuck set {stuck}"
    assert any(op.get("maint") and op["cs"] == 0 for op in tb.ops), "maintenance op to CS0 did not run"

    tb.block = 0
    await tb.run()
    tb.finish()
    assert all(r.entry.done for r in reqs)
