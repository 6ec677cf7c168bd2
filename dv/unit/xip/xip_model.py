from collections import deque

from cocotb.triggers import FallingEdge, RisingEdge

LINE_BYTES = 64
WORD_BYTES = 8

OKAY = 0
SLVERR = 2
DECERR = 3

FIXED = 0
INCR = 1
WRAP = 2


class Region:
    def __init__(self, base, size, cs, ok):
        self.base = base
        self.size = size
        self.cs = cs
        self.ok = ok

    def contains(self, addr):
        return self.base <= addr < self.base + self.size


# Two ok regions on channel 0 back to back, so a prefetch off the end of the
# first one leaves its chip select; one ok region on channel 1; one region
# whose chip select is not ok.
DEFAULT_REGIONS = [
    Region(0x1000_0000, 0x2000, 0, True),
    Region(0x1000_2000, 0x1000, 1, True),
    Region(0x2000_0000, 0x2000, 2, True),
    Region(0x3000_0000, 0x1000, 3, False),
]


def lookup(regions, addr):
    """Decoder answer for one address: (hit, ok, cs). Lowest CS wins."""
    for region in sorted(regions, key=lambda r: r.cs):
        if region.contains(addr):
            return True, region.ok, region.cs
    return False, False, 0


def location(regions, cs, addr):
    """Device byte an access of `cs` reaches: the address bits below the CS size."""
    for region in regions:
        if region.cs == cs:
            return (cs + 1) << 32 | addr % region.size
    return addr


def decoded_location(regions, addr):
    """Device byte an address reaches under a map, or None where it is not usable."""
    hit, ok, cs = lookup(regions, addr)
    return location(regions, cs, addr) if hit and ok else None


class Memory:
    """Device bytes, keyed by location, with their write history for ordering checks."""

    def __init__(self):
        self.history = {}

    @staticmethod
    def initial(addr):
        folded = (addr ^ (addr >> 32) * 0x0100_0193) & 0xFFFF_FFFF
        mixed = (folded * 0x9E3779B1) & 0xFFFF_FFFF
        return (mixed >> 24) ^ (folded & 0xFF)

    def write(self, locations, data, time):
        for where, value in zip(locations, data):
            self.history.setdefault(where, []).append((time, value))

    def value_at(self, addr, time):
        """Value a fill accepted at edge `time` reads (writes strictly older)."""
        value = self.initial(addr)
        for written, byte in self.history.get(addr, []):
            if written < time:
                value = byte
        return value

    def versions(self, addrs, ar_time):
        """Edges whose memory state a fill may read for a read accepted at `ar_time`."""
        edges = {ar_time}
        for addr in addrs:
            for written, _byte in self.history.get(addr, []):
                if written >= ar_time:
                    edges.add(written + 1)
        return sorted(edges)

    def allowed(self, addr, ar_time):
        """Values a read accepted at edge `ar_time` may return for one byte.

        Every write that entered its queue before the AR was accepted must be
        visible; later writes may or may not be.
        """
        values = {self.value_at(addr, ar_time)}
        for written, byte in self.history.get(addr, []):
            if written >= ar_time:
                values.add(byte)
        return values


def burst_beats(addr, length, size, burst):
    """Beat addresses and byte lanes of one AXI read burst, per the AXI rules."""
    count = length + 1
    nbytes = 1 << size
    aligned = (addr // nbytes) * nbytes
    container = nbytes * count
    boundary = (addr // container) * container
    beats = []
    for beat in range(count):
        if beat == 0 or burst == FIXED:
            current = addr
        elif burst == WRAP:
            current = boundary + (aligned - boundary + beat * nbytes) % container
        else:
            current = aligned + beat * nbytes
        word = (current // WORD_BYTES) * WORD_BYTES
        lower = current - word
        upper = (current // nbytes) * nbytes + nbytes - 1 - word
        beats.append((current, list(range(lower, upper + 1))))
    return beats


def burst_error(addr, length, size, burst):
    """SLVERR for a burst the port refuses at a mapped address, else None."""
    if burst not in (INCR, WRAP) or size > 3:
        return SLVERR
    nbytes = 1 << size
    if burst == WRAP:
        if length + 1 not in (2, 4, 8, 16) or addr % nbytes:
            return SLVERR
    else:
        last = (addr // nbytes) * nbytes + (length + 1) * nbytes - 1
        if last // 4096 != addr // 4096:
            return SLVERR
    return None


class PortActivity:
    """Work that keeps the XIP port from reading idle to the power manager.

    The port is busy while an accepted AR has not had its last R beat, while a fill request
    waits for the decoder, and while a line is being filled. A line leaves its fill state at
    the edge after its last word is written. Every term counts as it stands after a clock edge,
    so the port reads idle in the cycle after the edge that ended the last of them.
    """

    def __init__(self):
        self.reads = 0
        self.fills = 0  # taken by the decoder, words still to come
        self.fill_end = None  # edge of the last word of the latest finished fill

    def ar_accepted(self):
        self.reads += 1

    def read_done(self):
        self.reads -= 1

    def fill_taken(self):
        self.fills += 1

    def fill_finished(self, edge):
        self.fills -= 1
        self.fill_end = edge if self.fill_end is None else max(self.fill_end, edge)

    def idle(self, edge, request_waiting):
        """Idle output sampled at `edge`, given the request valid of the same cycle."""
        filling = self.fills > 0 or (self.fill_end is not None and self.fill_end >= edge - 1)
        return self.reads == 0 and not request_waiting and not filling


class Fill:
    def __init__(self, line, channel, words, accept_time, prefetch, addr):
        self.line = line
        self.channel = channel
        self.words = words  # list of (word index, data, error, delay before)
        self.accept_time = accept_time
        self.prefetch = prefetch
        self.addr = addr
        self.next_time = None


class Request:
    def __init__(self, time, addr, line, cs, prefetch, dropped):
        self.time = time
        self.addr = addr
        self.line = line
        self.cs = cs
        self.prefetch = prefetch
        self.dropped = dropped


class XipEnv:
    """Decoder, channels, invalidation driver and scoreboard around els_xip."""

    def __init__(self, dut, rng, regions=None):
        self.dut = dut
        self.rng = rng
        self.regions = regions or DEFAULT_REGIONS
        self.region_history = [(0, self.regions)]  # (first edge a lookup sees it, map)
        self.memory = Memory()
        self.now = 0
        self.errors = []
        # decoder settings
        self.ready_prob = 0.7
        self.closed = False
        self.hold_requests = False
        self.hold_prefetch = False
        self.held_channels = set()  # channels a commit holds
        self.refused_cs = set()  # CS whose EN or VALID fell after the AR: fills are refused
        # commit apply: the flush pulse and the switch to the new map
        self.next_regions = None
        self.flush_now = False
        self.flush_edges = []
        self.flush_snapshots = []
        # channel settings
        self.first_delay = (2, 12)
        self.channel_delay = {}  # per-channel override of first_delay
        self.word_gap = (0, 2)
        self.error_prob = 0.0
        self.shuffle_prob = 0.0
        self.stall_after_first = 0
        self.free = [8, 8]
        # state
        self.channels = [deque(), deque()]
        self.requests = []
        self.pending_inv = deque()
        self.error_words = {}  # word address -> edges at which an error word was delivered
        self.expected = deque()
        self.ar_log = []
        self.r_log = []
        self.outstanding = 0
        self.max_outstanding = 0
        self.in_reset = False
        # idle output against the model, with its changes by edge
        self.activity = PortActivity()
        self.idle_log = []
        self.idle_misses = 0

    # DRIVERS, ALL AT THE FALLING EDGE

    def init_inputs(self):
        dut = self.dut
        dut.ad_xl_hit.value = 0
        dut.ad_xl_ok.value = 0
        dut.ad_xl_cs.value = 0
        dut.ad_xrq_ready.value = 0
        dut.ad_xrq_drop.value = 0
        dut.ad_inv_valid.value = 0
        dut.ad_inv_addr.value = 0
        dut.ad_inv_len.value = 0
        dut.sc_free.value = self.free[0] | (self.free[1] << 4)
        dut.rp_xw_valid.value = 0
        dut.rp_xw_line.value = 0
        dut.rp_xw_word.value = 0
        dut.rp_xw_data.value = 0
        dut.rp_xw_err.value = 0
        dut.pm_close.value = 0
        dut.pf_depth.value = 0
        dut.rg_xip_flush.value = 0
        dut.cfg_gate_hold.value = 16
        dut.dft_cg_enable.value = 0

    def reset_state(self):
        """Forget everything in flight, as the design does on reset."""
        for queue in self.channels:
            queue.clear()
        self.pending_inv.clear()
        self.expected.clear()
        self.outstanding = 0
        self.activity = PortActivity()

    async def drive(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            edge = self.now + 1  # edge at which the values driven now are sampled
            dut.sc_free.value = self.free[0] | (self.free[1] << 4)

            # commit apply: the flush is sampled at the same edge as the new map
            # becomes active, and the hold drops with it
            if self.flush_now:
                self.flush_now = False
                dut.rg_xip_flush.value = 0
                self.regions = self.next_regions
                self.region_history.append((edge, self.regions))
                self.next_regions = None
                self.held_channels = set()
            elif self.next_regions is not None and not self.in_reset:
                dut.rg_xip_flush.value = 1
                self.flush_now = True
                self.flush_edges.append(edge)
                self.flush_snapshots.append(self.line_snapshot())

            # lookup, combinational in the decoder
            addr = int(dut.xp_xl_addr.value)
            hit, ok, cs = lookup(self.regions, addr)
            dut.ad_xl_hit.value = int(hit)
            dut.ad_xl_ok.value = int(ok)
            dut.ad_xl_cs.value = cs

            # invalidation by a system write chunk entering its queue
            inv_now = False
            if self.pending_inv and not self.in_reset:
                inv_addr, inv_data, callback = self.pending_inv.popleft()
                dut.ad_inv_valid.value = 1
                dut.ad_inv_addr.value = inv_addr
                dut.ad_inv_len.value = len(inv_data) - 1
                where = []
                for byte_addr in range(inv_addr, inv_addr + len(inv_data)):
                    hit, _ok, cs = lookup(self.regions, byte_addr)
                    where.append(location(self.regions, cs, byte_addr) if hit else byte_addr)
                self.memory.write(where, inv_data, edge)
                inv_now = True
                if callback is not None:
                    callback(edge)
            else:
                dut.ad_inv_valid.value = 0

            # fill and prefetch requests; a queue takes one entry per cycle,
            # so no request is taken in the cycle of a write chunk
            ready = 0
            drop = 0
            if int(dut.xb_xrq_valid.value) and not self.in_reset:
                held = (self.hold_requests or
                        (self.hold_prefetch and int(dut.xb_xrq_prefetch.value)) or
                        (int(dut.xb_xrq_cs.value) >> 1) in self.held_channels)
                take = not inv_now and not held and self.rng.random() < self.ready_prob
                if take:
                    ready = 1
                    self._take_request(edge)
                    drop = int(self.requests[-1].dropped)
            dut.ad_xrq_ready.value = ready
            dut.ad_xrq_drop.value = drop

            # fill words
            valid = 0
            lines = 0
            words = 0
            data = 0
            errs = 0
            for channel in range(2):
                word = self._next_word(channel, edge)
                if word is None:
                    continue
                line, index, value, err = word
                valid |= 1 << channel
                lines |= line << (3 * channel)
                words |= index << (3 * channel)
                data |= value << (64 * channel)
                errs |= err << channel
            dut.rp_xw_valid.value = valid
            dut.rp_xw_line.value = lines
            dut.rp_xw_word.value = words
            dut.rp_xw_data.value = data
            dut.rp_xw_err.value = errs

    def _take_request(self, edge):
        dut = self.dut
        addr = int(dut.xb_xrq_addr.value)
        line = int(dut.xb_xrq_line.value)
        cs = int(dut.xb_xrq_cs.value)
        prefetch = bool(int(dut.xb_xrq_prefetch.value))
        hit, _ok, hit_cs = lookup(self.regions, addr)
        dropped = prefetch and (self.closed or not hit or hit_cs != cs)
        refused = not prefetch and cs in self.refused_cs
        self.requests.append(Request(edge, addr, line, cs, prefetch, dropped or refused))
        if refused:
            # the buffer ends the fill at once, every word an error
            base = addr & ~(LINE_BYTES - 1)
            for index in range(LINE_BYTES // WORD_BYTES):
                self.error_words.setdefault(base + index * WORD_BYTES, []).append(edge)
        if dropped or refused:
            return
        if prefetch and addr % LINE_BYTES:
            self.errors.append(f"prefetch address 0x{addr:08x} is not a line base")
        base = addr & ~(LINE_BYTES - 1)
        critical = (addr % LINE_BYTES) // WORD_BYTES
        order = [(critical + k) % 8 for k in range(8)]
        if self.rng.random() < self.shuffle_prob:
            rest = order[1:]
            self.rng.shuffle(rest)
            order = order[:1] + rest
        error_from = None
        error_single = None
        if self.rng.random() < self.error_prob:
            if self.rng.random() < 0.5:
                error_from = self.rng.randrange(8)
            else:
                error_single = self.rng.randrange(8)
        channel = cs >> 1
        first_delay = self.channel_delay.get(channel, self.first_delay)
        words = []
        for position, index in enumerate(order):
            value = 0
            word_addr = base + index * WORD_BYTES
            for byte in range(WORD_BYTES):
                where = location(self.regions, cs, word_addr + byte)
                value |= self.memory.value_at(where, edge) << (8 * byte)
            err = int((error_from is not None and position >= error_from) or
                      position == error_single)
            if err:
                # an error word carries no valid data
                value ^= 0xA5A5_5A5A_0FF0_F00F
            if position == 0:
                delay = self.rng.randint(*first_delay)
            elif position == 1 and self.stall_after_first:
                delay = self.stall_after_first
            else:
                delay = self.rng.randint(*self.word_gap)
            words.append((index, value, err, delay))
        self.channels[channel].append(Fill(line, channel, words, edge, prefetch, addr))
        self.activity.fill_taken()

    def _next_word(self, channel, edge):
        queue = self.channels[channel]
        if not queue or self.in_reset:
            return None
        fill = queue[0]
        if fill.next_time is None:
            fill.next_time = max(edge, fill.accept_time + 1) + fill.words[0][3]
        if edge < fill.next_time:
            return None
        index, value, err, _delay = fill.words.pop(0)
        if err:
            word_addr = (fill.addr & ~(LINE_BYTES - 1)) + index * WORD_BYTES
            self.error_words.setdefault(word_addr, []).append(edge)
        if fill.words:
            fill.next_time = edge + 1 + fill.words[0][3]
        else:
            queue.popleft()
            self.activity.fill_finished(edge)
        return fill.line, index, value, err

    def line_snapshot(self):
        """Line states, stale and reader bits of the buffer as they are now."""
        buf = self.dut.u_buf
        return {
            "state": [int(buf.line_state_q[i].value) for i in range(8)],
            "stale": int(buf.line_stale_q.value),
            "reader": int(buf.line_reader_q.value),
            "pin": int(buf.line_pin_q.value),
        }

    async def commit(self, regions, channel, drain=10):
        """Hold a channel, then apply a new map with a flush, as a register commit does."""
        self.held_channels = {channel}
        for _ in range(drain):
            await RisingEdge(self.dut.clk)
        self.next_regions = regions
        while self.next_regions is not None:
            await RisingEdge(self.dut.clk)
        return self.flush_edges[-1]

    def maps_since(self, edge):
        """Every map a lookup or fill may have used from `edge` on."""
        starts = [start for start, _ in self.region_history[1:]] + [None]
        return [regions for (_, regions), end in zip(self.region_history, starts)
                if end is None or end > edge]

    def invalidate(self, addr, length, callback=None, data=None):
        """Queue a system write chunk of `length` bytes; new data goes to memory."""
        if data is None:
            data = bytes(self.rng.randrange(256) for _ in range(length))
        self.pending_inv.append((addr, data, callback))

    # MONITORS, AT THE RISING EDGE

    async def monitor(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            self.now += 1
            if not int(dut.rst_n.value):
                continue
            self._check_idle()
            if int(dut.x_arvalid.value) and int(dut.x_arready.value):
                self._accept_ar()
            if int(dut.x_rvalid.value) and int(dut.x_rready.value):
                self._check_beat()

    def _check_idle(self):
        """xp_idle before this edge against the model after the previous one."""
        dut = self.dut
        seen = int(dut.xp_idle.value)
        expected = int(self.activity.idle(self.now, bool(int(dut.xb_xrq_valid.value))))
        if not self.idle_log or self.idle_log[-1][1] != seen:
            self.idle_log.append((self.now, seen))
        if seen != expected:
            self.idle_misses += 1
            if self.idle_misses <= 5:
                self.errors.append(
                    f"edge {self.now}: xp_idle {seen}, expected {expected} "
                    f"({self.activity.reads} reads, {self.activity.fills} fills, "
                    f"last fill word at {self.activity.fill_end})")

    def _accept_ar(self):
        dut = self.dut
        addr = int(dut.x_araddr.value)
        length = int(dut.x_arlen.value)
        size = int(dut.x_arsize.value)
        burst = int(dut.x_arburst.value)
        ident = int(dut.x_arid.value)
        # the AR register holds it for a cycle, so the lookup sees the map of the next edge
        decode_map = self.next_regions if self.flush_now else self.regions
        hit, ok, cs = lookup(decode_map, addr)
        # an unmapped address answers DECERR ahead of every burst check
        resp = DECERR if not hit else burst_error(addr, length, size, burst)
        if resp is None:
            resp = OKAY if ok else SLVERR
        beats = deque()
        for index, (beat_addr, lanes) in enumerate(burst_beats(addr, length, size, burst)):
            beats.append((beat_addr, lanes, index == length))
        record = {
            "id": ident, "addr": addr, "len": length, "size": size, "burst": burst,
            "time": self.now, "resp": resp, "beats": beats, "done": None, "first": None,
            "resps": [], "times": [], "cs": cs, "lines": {},
        }
        self.expected.append(record)
        self.ar_log.append(record)
        self.outstanding += 1
        self.activity.ar_accepted()
        self.max_outstanding = max(self.max_outstanding, self.outstanding)
        if self.outstanding > 4:
            self.errors.append(f"{self.outstanding} ARs accepted at edge {self.now}")

    def _check_beat(self):
        dut = self.dut
        rid = int(dut.x_rid.value)
        rresp = int(dut.x_rresp.value)
        rlast = int(dut.x_rlast.value)
        if not self.expected:
            self.errors.append(f"R beat without an AR at edge {self.now}")
            return
        record = self.expected[0]
        beat_addr, lanes, last = record["beats"].popleft()
        self.r_log.append((self.now, rid, beat_addr, rresp))
        record["resps"].append(rresp)
        record["times"].append(self.now)
        if record["first"] is None:
            record["first"] = self.now
        where = f"AR 0x{record['addr']:08x} beat 0x{beat_addr:08x} edge {self.now}"
        if rid != record["id"]:
            self.errors.append(f"{where}: RID {rid}, expected {record['id']}")
        if rlast != int(last):
            self.errors.append(f"{where}: RLAST {rlast}, expected {int(last)}")
        if record["resp"] != OKAY:
            if rresp != record["resp"]:
                self.errors.append(f"{where}: RRESP {rresp}, expected {record['resp']}")
        elif rresp == SLVERR:
            word_addr = beat_addr & ~(WORD_BYTES - 1)
            times = self.error_words.get(word_addr, [])
            if not any(record["time"] <= t < self.now for t in times):
                self.errors.append(f"{where}: SLVERR without an error word")
        elif rresp != OKAY:
            self.errors.append(f"{where}: RRESP {rresp}, expected OKAY")
        else:
            data = int(dut.x_rdata.value)
            word_addr = beat_addr & ~(WORD_BYTES - 1)
            # A read decoded before a commit may get data from its own CS under any later
            # map, or from a line filled under the new map; one decoded after it has one
            # place to read from.
            maps = self.maps_since(record["time"] + 1)
            for lane in lanes:
                byte = (data >> (8 * lane)) & 0xFF
                places = set()
                for regions in maps:
                    places.add(location(regions, record["cs"], word_addr + lane))
                    if len(maps) > 1:
                        places.add(decoded_location(regions, word_addr + lane))
                places.discard(None)
                allowed = set()
                for place in places:
                    allowed |= self.memory.allowed(place, record["time"])
                if len(maps) == 1 and len(places) == 1:
                    line = (word_addr + lane) // LINE_BYTES
                    record["lines"].setdefault(line, []).append((places.pop(), byte))
                if byte not in allowed:
                    self.errors.append(
                        f"{where}: byte 0x{word_addr + lane:08x} is 0x{byte:02x}, "
                        f"allowed {sorted(allowed)}")
                    break
        if last:
            self._check_lines(record)
            record["done"] = self.now
            self.expected.popleft()
            self.outstanding -= 1
            self.activity.read_done()

    def _check_lines(self, record):
        """Every byte a burst reads from one line comes from one version of that line.

        A write that lands between two visits of a line in one burst must not split it:
        the burst keeps the line it bound first.
        """
        for line, reads in record["lines"].items():
            edges = self.memory.versions({place for place, _ in reads}, record["time"])
            if not any(all(self.memory.value_at(place, edge) == byte for place, byte in reads)
                       for edge in edges):
                self.errors.append(
                    f"AR 0x{record['addr']:08x}: line 0x{line * LINE_BYTES:08x} "
                    f"mixes data from more than one version")

    # QUERIES

    def demand_requests(self, since=0):
        return [r for r in self.requests if not r.prefetch and r.time >= since]

    def prefetch_requests(self, since=0):
        return [r for r in self.requests if r.prefetch and r.time >= since]

    def check(self):
        assert not self.errors, "\n".join(self.errors[:20])
