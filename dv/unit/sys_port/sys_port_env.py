import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import Event, FallingEdge, ReadOnly, RisingEdge

from cocotbext.axi.axi_channels import (
    AxiARBus,
    AxiARSource,
    AxiARTransaction,
    AxiAWBus,
    AxiAWSource,
    AxiAWTransaction,
    AxiBBus,
    AxiBSink,
    AxiRBus,
    AxiRSink,
    AxiWBus,
    AxiWSource,
    AxiWTransaction,
)

from sys_port_model import (
    OKAY,
    SLVERR,
    WORD,
    Burst,
    OpenTransactions,
    Region,
    RegionTable,
    WriteBurst,
    range_words,
)

MEM_SIZE = 0x80000
BUF_WORDS = 128
CLK_NS = 3

# Regions: two devices per channel, one refused select and one that times out on reads
REGIONS = [
    Region(0x00000, 0x10000, cs=0),
    Region(0x10000, 0x10000, cs=2),
    Region(0x20000, 0x01000, cs=1, ok=False),
    Region(0x21000, 0x01000, cs=3, read_err=True),
    Region(0x22000, 0x01000, cs=1),
    Region(0x23000, 0x01000, cs=3),
]
UNMAPPED = 0x40000


def random_pause(rng, busy):
    """Endless pause pattern with the given fraction of paused cycles."""
    while True:
        yield rng.random() < busy


class TbError(Exception):
    pass


class ReadEntry:
    def __init__(self, burst, resp, beats, path):
        self.burst = burst
        self.resp = resp
        self.beats = beats  # per beat: (resp, {lane: byte})
        self.path = path
        self.done = Event()


class WriteEntry:
    def __init__(self, burst, resp, path):
        self.burst = burst
        self.resp = resp
        self.path = path
        self.done = Event()


class SysPortEnv:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.table = RegionTable(REGIONS)
        self.errors = []
        self.debug = False
        self.cycle = 0
        self.max_cycles = 400000
        self.in_reset = True

        # Device-side knobs
        self.p_rrq_ready = 1.0
        self.p_wrq_ready = 1.0
        self.p_wb_ready = 1.0
        self.p_rb_fill = 1.0
        self.rb_hold = False

        # CS state at enqueue: usable (EN and VALID) and held by a commit, one bit per CS. A
        # commit stops new write chunks (cs_wr_held) before it holds the decoder too (cs_held).
        self.cs_ok = 0xF
        self.cs_held = 0
        self.cs_wr_held = 0
        self.refused = 0

        # Memories: the device's, written from buffer words, and the AXI reference
        init = bytes(self.rng.getrandbits(8) for _ in range(MEM_SIZE))
        self.dev_mem = bytearray(init)
        self.ref_mem = bytearray(init)

        self.ar_count = 0
        self.aw_count = 0
        self.r_beats = 0
        self.b_count = 0
        self._clear_state()

        cocotb.start_soon(Clock(dut.clk, CLK_NS, unit="ns").start())

        self.aw = AxiAWSource(AxiAWBus.from_prefix(dut, "s"), dut.clk, dut.rst_n, False)
        self.w = AxiWSource(AxiWBus.from_prefix(dut, "s"), dut.clk, dut.rst_n, False)
        self.b = AxiBSink(AxiBBus.from_prefix(dut, "s"), dut.clk, dut.rst_n, False)
        self.ar = AxiARSource(AxiARBus.from_prefix(dut, "s"), dut.clk, dut.rst_n, False)
        self.r = AxiRSink(AxiRBus.from_prefix(dut, "s"), dut.clk, dut.rst_n, False)

        self._drive_idle()
        cocotb.start_soon(self._device_loop())
        cocotb.start_soon(self._r_check())
        cocotb.start_soon(self._b_check())

    # ------------------------------------------------------------------
    # state
    # ------------------------------------------------------------------

    def _clear_state(self):
        self.exp_rrq = deque()
        self.exp_wrq = [deque(), deque()]  # per channel, in the order its words are pushed
        self.exp_words = [deque(), deque()]
        self.rd_exp = [deque() for _ in range(8)]
        self.wr_exp = [deque() for _ in range(8)]
        self.rb_pending = [deque(), deque()]
        self.rb_fifo = [deque(), deque()]
        self.wb_fifo = [deque(), deque()]
        self.rrq_log = []
        self.wrq_log = []
        self.push_log = []
        self.r_cycles = []
        self.w_cycles = []
        self.r_cur = None
        # Idle output against the model: handshakes and idle changes by cycle
        self.open = OpenTransactions()
        self.handshakes = []
        self.idle_log = []
        self.idle_misses = 0

    def fail(self, msg):
        self.errors.append(msg)
        self.dut._log.error(msg)

    def check(self):
        failed = int(self.dut.u_chk.fail_count.value)
        if failed and not any("checker" in e for e in self.errors):
            self.fail(f"{failed} checker assertions failed")
        if self.errors:
            raise TbError("; ".join(self.errors[:5]))

    def _drive_idle(self):
        d = self.dut
        self.driven = {}
        d.pm_close.value = 0
        d.ad_arl_hit.value = 0
        d.ad_arl_ok.value = 0
        d.ad_arl_cs.value = 0
        d.ad_awl_hit.value = 0
        d.ad_awl_ok.value = 0
        d.ad_awl_cs.value = 0
        d.ad_rrq_ready.value = 0
        d.ad_rrq_refused.value = 0
        d.ad_wrq_ready.value = 0
        d.ad_cs_ok.value = 0xF
        d.ad_cs_held.value = 0
        d.wb_ready.value = 0
        d.rb_valid.value = 0
        d.rb_data.value = 0
        d.rb_err.value = 0

    # ------------------------------------------------------------------
    # reset and clocking
    # ------------------------------------------------------------------

    async def reset(self, cycles=5):
        self.in_reset = True
        self.dut.rst_n.value = 0
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)
        for source in (self.aw, self.w, self.ar):
            source.clear()
        for sink in (self.b, self.r):
            sink.clear()
        self._clear_state()
        # Writes in flight may have reached the device only in part
        self.ref_mem[:] = self.dev_mem
        self.dut.rst_n.value = 1
        self.in_reset = False

    async def cycles(self, n):
        for _ in range(n):
            await RisingEdge(self.dut.clk)
        self.check()

    def set_backpressure(self, busy):
        """Random valid gaps on the master side and ready gaps on R and B."""
        for ch in (self.aw, self.w, self.ar, self.b, self.r):
            if busy > 0:
                ch.set_pause_generator(random_pause(self.rng, busy))
            else:
                ch.clear_pause_generator()
                ch.pause = False

    # ------------------------------------------------------------------
    # master side
    # ------------------------------------------------------------------

    def make_write(self, ident, addr, length, size, burst, stray_strobes=False):
        data = []
        strb = []
        probe = Burst(ident, addr, length, size, burst)
        for i in range(length + 1):
            data.append(self.rng.getrandbits(64))
            lanes = 0
            for lane in probe.beat_lanes(i) if size <= 3 else range(WORD):
                lanes |= 1 << lane
            pick = self.rng.random()
            if pick < 0.7:
                mask = lanes
            else:
                mask = lanes & self.rng.getrandbits(8)
            if stray_strobes:
                mask |= self.rng.getrandbits(8) & ~lanes & 0xFF
            strb.append(mask)
        return WriteBurst(ident, addr, length, size, burst, data, strb)

    def send_write(self, wb, send_data=True):
        resp = wb.response(self.table)
        path = wb.path(self.table)
        entry = WriteEntry(wb, resp, path)
        self.wr_exp[wb.ident].append(entry)
        if resp == OKAY:
            region = self.table.lookup(wb.addr)
            for chunk in wb.chunks():
                self.exp_wrq[path].append((wb, region.cs, chunk))
            self.exp_words[path].extend((data, strb, wb) for data, strb in wb.packed_words())
            wb.apply(self.ref_mem)
        self.aw.send_nowait(
            AxiAWTransaction(
                awid=wb.ident, awaddr=wb.addr, awlen=wb.length, awsize=wb.size, awburst=wb.burst
            )
        )
        if send_data:
            self.send_wdata(wb)
        return entry

    def send_wdata(self, wb):
        for i in range(wb.beats):
            self.w.send_nowait(
                AxiWTransaction(wdata=wb.data[i], wstrb=wb.strb[i], wlast=int(i == wb.length))
            )

    def send_read(self, burst):
        resp = burst.response(self.table)
        path = burst.path(self.table)
        beats = []
        if resp == OKAY:
            region = self.table.lookup(burst.addr)
            nwords = len(burst.words())
            owner = burst.beat_words()
            for i in range(burst.beats):
                err = region.read_err and owner[i] >= nwords // 2
                lanes = {}
                base = burst.beat_addr(i) & ~(WORD - 1)
                for lane in burst.beat_lanes(i):
                    lanes[lane] = self.ref_mem[base + lane]
                beats.append((SLVERR if err else OKAY, lanes))
            self.exp_rrq.append((burst, region.cs))
        else:
            beats = [(resp, {}) for _ in range(burst.beats)]
        entry = ReadEntry(burst, resp, beats, path)
        self.rd_exp[burst.ident].append(entry)
        self.ar.send_nowait(
            AxiARTransaction(
                arid=burst.ident,
                araddr=burst.addr,
                arlen=burst.length,
                arsize=burst.size,
                arburst=burst.burst,
            )
        )
        return entry

    def expect_refused_read(self, entry):
        """A read decoded OKAY whose CS is unusable at enqueue: SLVERR beats, no request."""
        self.exp_rrq = deque(e for e in self.exp_rrq if e[0] is not entry.burst)
        entry.resp = SLVERR
        entry.beats = [(SLVERR, {}) for _ in entry.beats]

    def expect_refused_write(self, entry, ref_before):
        """A write whose data starts while its CS is unusable: no word, no chunk, B SLVERR."""
        for ch in range(2):
            self.exp_wrq[ch] = deque(e for e in self.exp_wrq[ch] if e[0] is not entry.burst)
            self.exp_words[ch] = deque(e for e in self.exp_words[ch] if e[2] is not entry.burst)
        self.ref_mem[:] = ref_before
        entry.resp = SLVERR

    def pending(self):
        return sum(len(q) for q in self.rd_exp) + sum(len(q) for q in self.wr_exp)

    async def quiesce(self, limit=100000):
        """Wait until every sent transaction completed, then check leftovers."""
        for _ in range(limit):
            if self.pending() == 0:
                break
            await RisingEdge(self.dut.clk)
            if self.errors:
                break
        else:
            self.fail(f"timeout with {self.pending()} transactions open")
        await self.cycles(4)
        chunks = sum(len(q) for q in self.exp_wrq)
        if self.exp_rrq or chunks:
            self.fail(f"requests never seen: {len(self.exp_rrq)} reads {chunks} chunks")
        if int(self.dut.sp_wr_open.value):
            self.fail(f"sp_wr_open {int(self.dut.sp_wr_open.value):#b} with every write answered")
        for ch in range(2):
            if self.exp_words[ch] or self.wb_fifo[ch]:
                self.fail(
                    f"ch{ch}: {len(self.exp_words[ch])} words expected, "
                    f"{len(self.wb_fifo[ch])} left in the buffer"
                )
            if self.rb_fifo[ch] or self.rb_pending[ch]:
                self.fail(f"ch{ch}: read words left unpopped")
        self.check()

    # ------------------------------------------------------------------
    # response checks
    # ------------------------------------------------------------------

    async def _r_check(self):
        beat = 0
        while True:
            t = await self.r.recv()
            self.r_beats += 1
            if self.debug:
                self.dut._log.info("R id=%d last=%d cycle=%d", int(t.rid), int(t.rlast), self.cycle)
            rid = int(t.rid)
            data = int(t.rdata)
            resp = int(t.rresp)
            last = int(t.rlast)
            if self.r_cur is None:
                if not self.rd_exp[rid]:
                    self.fail(f"R beat for ID {rid} with no read open")
                    continue
                self.r_cur = self.rd_exp[rid][0]
                beat = 0
            cur = self.r_cur
            if rid != cur.burst.ident:
                self.fail(f"R beat ID {rid} inside transaction {cur.burst}")
            if beat >= cur.burst.beats:
                self.fail(f"{cur.burst}: too many beats")
                self.r_cur = None
                continue
            exp_resp, lanes = cur.beats[beat]
            if resp != exp_resp:
                self.fail(f"{cur.burst} beat {beat}: RRESP {resp} expected {exp_resp}")
            if exp_resp == OKAY:
                for lane, byte in lanes.items():
                    got = (data >> (8 * lane)) & 0xFF
                    if got != byte:
                        self.fail(
                            f"{cur.burst} beat {beat} lane {lane}: {got:#04x} expected {byte:#04x}"
                        )
                        break
            if last != int(beat == cur.burst.length):
                self.fail(f"{cur.burst} beat {beat}: RLAST {last}")
            beat += 1
            if last or beat == cur.burst.beats:
                self.rd_exp[rid].popleft()
                cur.done.set()
                self.r_cur = None

    async def _b_check(self):
        while True:
            t = await self.b.recv()
            self.b_count += 1
            bid = int(t.bid)
            resp = int(t.bresp)
            if not self.wr_exp[bid]:
                self.fail(f"B for ID {bid} with no write open")
                continue
            entry = self.wr_exp[bid].popleft()
            if resp != entry.resp:
                self.fail(f"{entry.burst}: BRESP {resp} expected {entry.resp}")
            if entry.resp == OKAY and any(e[0] is entry.burst for e in self.exp_wrq[entry.path]):
                self.fail(f"{entry.burst}: B before its last chunk was requested")
            entry.done.set()

    # ------------------------------------------------------------------
    # decoder, write buffers and read buffers
    # ------------------------------------------------------------------

    def _put(self, sig, value):
        if self.driven.get(sig._name) != value:
            sig.value = value
            self.driven[sig._name] = value

    def _lookup(self, addr_sig, hit_sig, ok_sig, cs_sig):
        try:
            addr = int(addr_sig.value)
        except ValueError:
            addr = UNMAPPED  # slice not loaded yet
        region = self.table.lookup(addr)
        self._put(hit_sig, int(region is not None))
        self._put(ok_sig, int(region is not None and region.ok))
        self._put(cs_sig, region.cs if region is not None else 0)

    def _on_rrq(self, cs, addr, length, wrap_lg, ident):
        self.rrq_log.append((self.cycle, ident, addr))
        if self.debug:
            self.dut._log.info("RRQ id=%d addr=%#x cycle=%d", ident, addr, self.cycle)
        if not self.exp_rrq:
            self.fail(f"unexpected read request {addr:#x}")
            return
        burst, exp_cs = self.exp_rrq.popleft()
        start, count, exp_wrap = burst.byte_range()
        got = (cs, addr, length, wrap_lg, ident)
        exp = (exp_cs, start, count - 1, exp_wrap, burst.ident)
        if got != exp:
            self.fail(f"read request {got} expected {exp} for {burst}")
        # Earlier reads of this ID on another path must have completed
        path = cs >> 1
        for entry in self.rd_exp[ident]:
            if entry.burst is burst:
                break
            if entry.path != path:
                self.fail(f"{burst} requested while {entry.burst} is open on path {entry.path}")
        region = self.table.lookup(addr)
        words = range_words(addr, length + 1, wrap_lg)
        for w, word in enumerate(words):
            data = self.rng.getrandbits(64)
            for a in word:
                lane = a % WORD
                data = (data & ~(0xFF << (8 * lane))) | (self.dev_mem[a] << (8 * lane))
            err = region is not None and region.read_err and w >= len(words) // 2
            self.rb_pending[path].append((data, err))

    def _on_wrq(self, cs, addr, length, wrap_lg, ident):
        self.wrq_log.append((self.cycle, ident, addr))
        path = cs >> 1
        if not (self.cs_ok >> cs) & 1:
            self.fail(f"write chunk {addr:#x} of CS {cs} enters its queue while the CS is unusable")
        if not self.exp_wrq[path]:
            self.fail(f"unexpected write request {addr:#x}")
            return
        burst, exp_cs, (start, count, exp_wrap) = self.exp_wrq[path].popleft()
        got = (cs, addr, length, wrap_lg, ident)
        exp = (exp_cs, start, count - 1, exp_wrap, burst.ident)
        if got != exp:
            self.fail(f"write request {got} expected {exp} for {burst}")
        for entry in self.wr_exp[ident]:
            if entry.burst is burst:
                break
            if entry.path != path:
                self.fail(f"{burst} requested while {entry.burst} is open on path {entry.path}")
        words = range_words(addr, length + 1, wrap_lg)
        if len(self.wb_fifo[path]) < len(words):
            self.fail(f"write request {addr:#x} raised with {len(self.wb_fifo[path])} of "
                      f"{len(words)} words in the buffer")
            return
        # The write path pops the buffer head, so the words must be this chunk's own
        for word in words:
            data, strb, owner = self.wb_fifo[path].popleft()
            if owner is not burst:
                self.fail(f"write request {addr:#x} of {burst} takes a word of {owner}")
            for a in word:
                lane = a % WORD
                if (strb >> lane) & 1:
                    self.dev_mem[a] = (data >> (8 * lane)) & 0xFF

    def _on_push(self, ch, data, strb):
        if not self.exp_words[ch]:
            self.fail(f"ch{ch}: unexpected buffer word")
            return
        exp_data, exp_strb, owner = self.exp_words[ch].popleft()
        mask = 0
        for lane in range(WORD):
            if (strb >> lane) & 1:
                mask |= 0xFF << (8 * lane)
        if strb != exp_strb or (data & mask) != exp_data:
            self.fail(
                f"ch{ch}: word {data:#018x}/{strb:#04x} expected {exp_data:#018x}/{exp_strb:#04x}"
            )
        self.wb_fifo[ch].append((data, strb, owner))
        self.push_log.append((self.cycle, ch, owner))

    def _check_idle(self):
        """sp_idle in this cycle against the model after the previous edge."""
        seen = int(self.dut.sp_idle.value)
        expected = int(self.open.idle())
        if not self.idle_log or self.idle_log[-1][1] != seen:
            self.idle_log.append((self.cycle, seen))
        if seen != expected:
            self.idle_misses += 1
            if self.idle_misses <= 5:
                self.fail(f"cycle {self.cycle}: sp_idle {seen}, expected {expected} "
                          f"({self.open.reads} reads, {self.open.writes} writes, "
                          f"{self.open.data_owed} W owed)")

    def _log_handshakes(self, ar, aw, wlast, rlast, b):
        """Record the handshakes of the coming edge and move the model over it."""
        for kind, fired in (("ar", ar), ("aw", aw), ("wlast", wlast), ("rlast", rlast), ("b", b)):
            if fired:
                self.handshakes.append((self.cycle, kind))
        self.open.edge(ar=ar, aw=aw, wlast=wlast, rlast=rlast, b=b)

    def handshake_cycles(self, kind, since=0):
        return [cycle for cycle, name in self.handshakes[since:] if name == kind]

    async def _device_loop(self):
        d = self.dut
        rng = self.rng
        while True:
            await FallingEdge(d.clk)
            self.cycle += 1
            if self.cycle > self.max_cycles:
                self.fail("cycle limit reached")
                self.max_cycles = 1 << 60
            if self.in_reset:
                self._drive_idle()
                continue

            self._lookup(d.sp_arl_addr, d.ad_arl_hit, d.ad_arl_ok, d.ad_arl_cs)
            self._lookup(d.sp_awl_addr, d.ad_awl_hit, d.ad_awl_ok, d.ad_awl_cs)
            # The decoder takes a read only for a usable CS and refuses one of an unusable CS
            # whose channel is not held
            rrq_cs = int(d.sp_rrq_cs.value) if int(d.sp_rrq_valid.value) else 0
            rrq_ok = (self.cs_ok >> rrq_cs) & 1
            rrq_held = (self.cs_held >> rrq_cs) & 1
            refuse = int(d.sp_rrq_valid.value) and not rrq_ok and not rrq_held
            self._put(d.ad_cs_ok, self.cs_ok)
            self._put(d.ad_cs_held, self.cs_held | self.cs_wr_held)
            self._put(d.ad_rrq_refused, int(refuse))
            self.refused += int(refuse)
            self._put(d.ad_rrq_ready, int(rng.random() < self.p_rrq_ready and rrq_ok and not rrq_held))
            wrq_cs = int(d.sp_wrq_cs.value) if int(d.sp_wrq_valid.value) else 0
            wrq_held = (self.cs_held >> wrq_cs) & 1
            self._put(d.ad_wrq_ready, int(rng.random() < self.p_wrq_ready and not wrq_held))

            wb_ready = 0
            rb_valid = 0
            rb_data = 0
            rb_err = 0
            for ch in range(2):
                if len(self.wb_fifo[ch]) < BUF_WORDS and rng.random() < self.p_wb_ready:
                    wb_ready |= 1 << ch
                if (
                    not self.rb_hold
                    and self.rb_pending[ch]
                    and len(self.rb_fifo[ch]) < BUF_WORDS
                    and rng.random() < self.p_rb_fill
                ):
                    self.rb_fifo[ch].append(self.rb_pending[ch].popleft())
                if self.rb_fifo[ch]:
                    data, err = self.rb_fifo[ch][0]
                    rb_valid |= 1 << ch
                    rb_data |= data << (64 * ch)
                    rb_err |= int(err) << ch
            self._put(d.wb_ready, wb_ready)
            self._put(d.rb_valid, rb_valid)
            self._put(d.rb_data, rb_data)
            self._put(d.rb_err, rb_err)

            await ReadOnly()
            if self.in_reset or not int(d.rst_n.value):
                continue
            self._check_idle()
            r_hs = int(d.s_rvalid.value) and int(d.s_rready.value)
            w_hs = int(d.s_wvalid.value) and int(d.s_wready.value)
            ar_hs = int(d.s_arvalid.value) and int(d.s_arready.value)
            aw_hs = int(d.s_awvalid.value) and int(d.s_awready.value)
            b_hs = int(d.s_bvalid.value) and int(d.s_bready.value)
            if r_hs:
                self.r_cycles.append(self.cycle)
            if w_hs:
                self.w_cycles.append(self.cycle)
            if ar_hs:
                self.ar_count += 1
            if aw_hs:
                self.aw_count += 1
            self._log_handshakes(ar_hs, aw_hs, w_hs and int(d.s_wlast.value),
                                 r_hs and int(d.s_rlast.value), b_hs)
            if int(d.sp_rrq_valid.value) and int(d.ad_rrq_ready.value):
                self._on_rrq(
                    int(d.sp_rrq_cs.value),
                    int(d.sp_rrq_addr.value),
                    int(d.sp_rrq_len.value),
                    int(d.sp_rrq_wrap_lg.value),
                    int(d.sp_rrq_id.value),
                )
            push = int(d.sp_wb_push.value)
            for ch in range(2):
                if (push >> ch) & 1:
                    if not (wb_ready >> ch) & 1:
                        self.fail(f"ch{ch}: push while the write buffer was not ready")
                    self._on_push(ch, int(d.sp_wb_data.value), int(d.sp_wb_strb.value))
            if int(d.sp_wrq_valid.value) and int(d.ad_wrq_ready.value):
                self._on_wrq(
                    int(d.sp_wrq_cs.value),
                    int(d.sp_wrq_addr.value),
                    int(d.sp_wrq_len.value),
                    int(d.sp_wrq_wrap_lg.value),
                    int(d.sp_wrq_id.value),
                )
            pop = int(d.sp_rb_pop.value)
            for ch in range(2):
                if (pop >> ch) & 1:
                    if not self.rb_fifo[ch]:
                        self.fail(f"ch{ch}: pop of an empty read buffer")
                    else:
                        self.rb_fifo[ch].popleft()
