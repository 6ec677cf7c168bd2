from collections import deque
from dataclasses import dataclass, field

from model.tlm_regs import RegisterModel

# BUS AND TOPOLOGY
BUS_BYTES = 8
NUM_CH = 2
CS_PER_CH = 2
NUM_CS = NUM_CH * CS_PER_CH

RESP_OKAY = 0
RESP_EXOKAY = 1
RESP_SLVERR = 2
RESP_DECERR = 3
RESP_NAMES = ("OKAY", "EXOKAY", "SLVERR", "DECERR")

BURST_FIXED = 0
BURST_INCR = 1
BURST_WRAP = 2

# SPLITTER CONSTANTS
CA_PERIODS_MAX = 4
TAIL_PERIODS = 1
WRITE_CHUNK = 512
BUF_WORDS = 128
XIP_LINE = 64
XIP_PREFETCH_MAX = 2  # lines a prefetch may read beyond a requested line

# OUTSTANDING LIMITS
MAX_XIP_READS = 4
MAX_SYS_READS = 8
MAX_SYS_WRITES = 8

# DEVICE CA LAYOUT
CA_PERIODS = 3
CMD_READ = 0x80
CMD_REG = 0x40
CMD_LINEAR = 0x20
CMD_PATTERN = 0x10
DEV_REG_CFG = 0
DEV_REG_PWR = 1
DEV_WRAP_BYTES = (16, 32, 64, 128)


def beat_addresses(addr, length, size, burst):
    """Byte addresses carried by each beat of an AXI burst, first beat first."""
    nbytes = 1 << size
    beats = length + 1
    aligned = addr & ~(nbytes - 1)
    result = []
    if burst == BURST_WRAP:
        container = nbytes * beats
        low = aligned & ~(container - 1)
        for i in range(beats):
            start = low + ((aligned - low) + i * nbytes) % container
            result.append(list(range(start, start + nbytes)))
        return result
    for i in range(beats):
        if burst == BURST_FIXED or i == 0:
            result.append(list(range(addr, aligned + nbytes)))
        else:
            start = aligned + i * nbytes
            result.append(list(range(start, start + nbytes)))
    return result


def byte_range(addr, length, size, burst):
    """Device byte span of a burst as (start, count, wrap container), container 0 when linear."""
    nbytes = 1 << size
    if burst == BURST_WRAP:
        container = nbytes * (length + 1)
        if container <= BUS_BYTES:
            return addr & ~(container - 1), container, 0
        return addr, container, container
    aligned = addr & ~(nbytes - 1)
    return addr, aligned + (length + 1) * nbytes - addr, 0


# CONFIGURATION


@dataclass
class CsConfig:
    base: int = 0
    size_lg: int = 0
    enabled: bool = False
    valid: bool = False
    var_lat: bool = False
    wrap_mode: bool = False
    ck_div: int = 0
    lat: int = 6
    wrap_lg: int = 5
    page_lg: int = 10
    cs_max: int = 1333
    hmin: int = 2
    timeout: int = 32
    wake_pulse: int = 100
    wake_time: int = 50000

    @property
    def size(self):
        return 4096 << self.size_lg

    @property
    def page(self):
        return 1 << self.page_lg

    def hits(self, addr):
        mask = ~(self.size - 1)
        return (addr & mask) == (self.base & mask)

    def offset(self, addr):
        return addr & (self.size - 1)

    def ck_cycles(self):
        return 4 if self.ck_div else 2

    def device_wrap(self, container):
        """A wrap burst uses the device's wrap command only when the sizes agree."""
        return bool(container) and self.wrap_mode and container == 1 << self.wrap_lg

    def burst_limit(self):
        """Bytes one CS# assertion may carry, counted from its even start."""
        periods = self.cs_max >> (1 + self.ck_div)
        data = periods - (CA_PERIODS_MAX + 2 * self.lat + TAIL_PERIODS)
        return max(0, 2 * data)


def lead_bytes(rx_delay, ck_div):
    """Bytes a resume near its page end reads ahead of the page end, so that a pause after its first data beat
    finds a period free at every period boundary."""
    period = 4 if ck_div else 2
    return 2 * -(-(rx_delay + 3) // period) + 2


def reset_config():
    return [CsConfig() for _ in range(NUM_CS)]


# SPLITTING


def split_pieces(cfg, start, count, container=0, device_wrap=False):
    """Largest pieces the splitter may cut from one queue entry with no buffer pressure.

    Returns (start, count) per piece in device byte offsets. A device wrap command
    continues the wrap sequence, so its pieces are counted in wrap order.
    """
    limit = cfg.burst_limit()
    pieces = []
    position = 0
    while position < count:
        if container and device_wrap:
            low = start & ~(container - 1)
            address = low + (start - low + position) % container
            room = count - position
        elif container:
            low = start & ~(container - 1)
            address = low + (start - low + position) % container
            room = min(count - position, low + container - address)
        else:
            address = start + position
            room = count - position
        if not (container and device_wrap):
            room = min(room, cfg.page - address % cfg.page)
        room = min(room, limit - (address & 1))
        if not container:
            room = min(room, ((address >> 3) + BUF_WORDS) * 8 - address)
        pieces.append((address, room))
        position += room
    return pieces


def write_chunks(start, count):
    """System writes enter the queue per 512-byte-aligned block."""
    chunks = []
    address = start
    end = start + count
    while address < end:
        stop = min(end, (address // WRITE_CHUNK + 1) * WRITE_CHUNK)
        chunks.append((address, stop - address))
        address = stop
    return chunks


UNDEFINED = "undefined"  # device byte whose contents a reset left undefined

# POWER STATES

POWER_UNKNOWN = "unknown"  # after reset, possibly asleep
POWER_ACTIVE = "active"
POWER_WAKING = "waking"
POWER_DPD = "deep power-down"
POWER_HS = "hybrid sleep"


@dataclass
class DeviceState:
    power: str = POWER_ACTIVE
    ready_at: int = 0
    wake_time: int = 1000  # the device's own wake time in cycles
    latency: int = 6
    fixed: bool = True
    wrap_bytes: int = 32

    def may_access(self, cycle, strict):
        if self.power in (POWER_DPD, POWER_HS):
            return False
        if self.power == POWER_WAKING:
            return cycle >= self.ready_at
        if self.power == POWER_UNKNOWN:
            return not strict
        return True


# TRANSACTIONS


@dataclass
class WriteTxn:
    seq: int
    wid: int
    addr: int
    length: int
    size: int
    burst: int
    t_aw: int
    cs: int
    resp: int
    beats: list = field(default_factory=list)
    t_last_w: int = None
    t_b: int = None


@dataclass
class ReadTxn:
    port: str
    rid: int
    addr: int
    length: int
    size: int
    burst: int
    t_ar: int
    cs: int
    resp: int
    beat: int = 0
    t_first: int = None
    t_last: int = None
    beat_resp: list = field(default_factory=list)
    sides: dict = field(default_factory=dict)


@dataclass
class HistoryEntry:
    seq: int
    value: int


class ControllerModel:
    """Expected behaviour of the controller seen from its ports.

    Every byte of every device keeps the values written to it in AXI write order.
    A read beat may return the newest value whose write had its B before the read
    was accepted, or any later value whose AW was accepted before the beat.
    """

    def __init__(self, fill=None):
        self.fill = fill  # contents of a never-written byte, fill(cs, offset), None if unknown
        self.cfg = reset_config()
        self.devices = [DeviceState() for _ in range(NUM_CS)]
        self.rwds_fault = [False] * NUM_CS
        self.strict_wake = False
        self.forget_on_dpd = False  # bytes not written since a deep power-down are unknown
        self.lost = [False] * NUM_CS  # the device went through deep power-down
        self.initial = [dict() for _ in range(NUM_CS)]  # offset -> int, frozenset or UNDEFINED
        self.history = [dict() for _ in range(NUM_CS)]  # offset -> [HistoryEntry]
        self.writes = {}
        self.seq = 0

    # CONFIGURATION
    def configure(self, cs, cfg):
        self.cfg[cs] = cfg
        device = self.devices[cs]
        if not cfg.var_lat:
            device.fixed = True
        device.latency = cfg.lat

    def set_valid(self, cs, valid):
        self.cfg[cs].valid = valid

    def lose_contents(self, cs):
        """Deep power-down: every byte of the device returns to its never-written contents.

        With ``forget_on_dpd`` those contents are unknown, and a read of a byte is
        checked again only once a write to it has completed.
        """
        self.initial[cs] = {}
        self.history[cs] = {}
        self.lost[cs] = True

    # ADDRESS DECODE
    def decode(self, addr):
        for cs in range(NUM_CS):
            if self.cfg[cs].hits(addr):
                return cs
        return None

    def expected_resp(self, addr, burst):
        cs = self.decode(addr)
        if cs is None:
            return None, RESP_DECERR
        if burst == BURST_FIXED:
            return cs, RESP_SLVERR
        cfg = self.cfg[cs]
        if not (cfg.enabled and cfg.valid):
            return cs, RESP_SLVERR
        return cs, RESP_OKAY

    # WRITES
    def new_write(self, wid, addr, length, size, burst, t_aw):
        cs, resp = self.expected_resp(addr, burst)
        txn = WriteTxn(self.seq, wid, addr, length, size, burst, t_aw, cs, resp)
        self.writes[self.seq] = txn
        self.seq += 1
        return txn

    def write_beat(self, txn, data, strb, cycle):
        """Record one W beat; return the (cs, offset, value) bytes it writes."""
        index = len(txn.beats)
        txn.beats.append((data, strb))
        written = []
        if txn.resp != RESP_OKAY or index > txn.length:
            return written
        cfg = self.cfg[txn.cs]
        for address in beat_addresses(txn.addr, txn.length, txn.size, txn.burst)[index]:
            lane = address % BUS_BYTES
            if (strb >> lane) & 1:
                value = (data >> (8 * lane)) & 0xFF
                offset = cfg.offset(address)
                self.history[txn.cs].setdefault(offset, []).append(HistoryEntry(txn.seq, value))
                written.append((txn.cs, offset, value))
        return written

    def write_done(self, txn, cycle):
        txn.t_b = cycle

    # READS
    def new_read(self, port, rid, addr, length, size, burst, t_ar):
        cs, resp = self.expected_resp(addr, burst)
        return ReadTxn(port, rid, addr, length, size, burst, t_ar, cs, resp)

    def initial_value(self, cs, offset):
        initial = self.initial[cs].get(offset)
        if initial is UNDEFINED:
            return None
        if initial is None and self.lost[cs] and self.forget_on_dpd:
            return None
        if initial is None and self.fill is not None:
            return self.fill(cs, offset)
        return initial

    def candidates(self, cs, offset, t_ar, t_beat):
        """Values a byte may hold in a read beat, oldest first, as (seq, values).

        The first element stands for the data before every write still in flight
        (seq None); None as a whole means the byte was never written and is unknown.
        """
        entries = self.history[cs].get(offset, [])
        base_index = -1
        for i in range(len(entries) - 1, -1, -1):
            txn = self.writes[entries[i].seq]
            if txn.t_b is not None and txn.t_b < t_ar:
                base_index = i
                break
        if base_index >= 0:
            base = {entries[base_index].value}
        else:
            initial = self.initial_value(cs, offset)
            if initial is None:
                return None
            base = set(initial) if isinstance(initial, frozenset) else {initial}
        result = [(None, base)]
        for entry in entries[base_index + 1:]:
            if self.writes[entry.seq].t_aw < t_beat:
                result.append((entry.seq, {entry.value}))
        return result

    def allowed(self, cs, offset, t_ar, t_beat):
        """Union of the values a byte may hold; None when any value is allowed."""
        result = self.candidates(cs, offset, t_ar, t_beat)
        if result is None:
            return None
        values = set()
        for _seq, group in result:
            values |= group
        return values

    def check_read_beat(self, txn, data, resp, cycle):
        """Check one R beat; return a list of mismatch strings."""
        problems = []
        index = txn.beat
        txn.beat += 1
        txn.beat_resp.append(resp)
        if txn.t_first is None:
            txn.t_first = cycle
        txn.t_last = cycle
        name = f"{txn.port} read {txn.addr:#x} id {txn.rid}"
        if index > txn.length:
            return [f"{name}: extra beat {index}"]
        expected = txn.resp
        if expected == RESP_OKAY and txn.cs is not None and self.rwds_fault[txn.cs]:
            if resp == RESP_SLVERR or (resp == RESP_OKAY and RESP_SLVERR not in txn.beat_resp[:-1]):
                expected = resp
            else:
                expected = RESP_SLVERR
        if resp != expected:
            problems.append(f"{name} beat {index}: resp {RESP_NAMES[resp]}, expected {RESP_NAMES[expected]}")
            return problems
        if resp != RESP_OKAY:
            return problems
        cfg = self.cfg[txn.cs]
        region = XIP_LINE if txn.port == "xip" else WRITE_CHUNK
        for address in beat_addresses(txn.addr, txn.length, txn.size, txn.burst)[index]:
            lane = address % BUS_BYTES
            value = (data >> (8 * lane)) & 0xFF if data is not None else None
            offset = cfg.offset(address)
            groups = self.candidates(txn.cs, offset, txn.t_ar, cycle)
            if groups is None:
                continue
            matching = [i for i, (_seq, group) in enumerate(groups) if value in group]
            if not matching:
                allowed = sorted(set().union(*(group for _seq, group in groups)))
                shown = "X" if value is None else f"{value:#04x}"
                problems.append(f"{name} beat {index} byte {address:#x}: {shown}, allowed {allowed}")
                continue
            # all old or all new per write chunk (system) or per line (XIP)
            for j in range(1, len(groups)):
                if min(matching) >= j:
                    side = "new"
                elif max(matching) < j:
                    side = "old"
                else:
                    continue
                key = (groups[j][0], offset // region)
                seen = txn.sides.setdefault(key, (side, address))
                if seen[0] != side:
                    problems.append(
                        f"{name}: byte {seen[1]:#x} is {seen[0]} and byte {address:#x} is {side} "
                        f"against write {groups[j][0]} in one {region}-byte region"
                    )
        return problems

    def prune(self, oldest_t_ar):
        """Drop history no outstanding or future read can return."""
        for cs in range(NUM_CS):
            for offset, entries in self.history[cs].items():
                if len(entries) < 4:
                    continue
                keep_from = 0
                for i in range(len(entries) - 1, -1, -1):
                    txn = self.writes[entries[i].seq]
                    if txn.t_b is not None and txn.t_b < oldest_t_ar:
                        keep_from = i
                        break
                if keep_from:
                    del entries[:keep_from]

    # RESET
    def reset(self, device_memory=None, undefined=None):
        """Controller reset: configuration returns to reset values, devices keep their data.

        device_memory, when given, holds what the PHY wrote to each device and
        becomes the new baseline, and the bytes in undefined (per CS) that a write
        still owed become unknown. Without it every byte with a write in flight may
        hold any of its candidate values.
        """
        for cs in range(NUM_CS):
            if device_memory is not None:
                for offset, value in device_memory[cs].items():
                    self.initial[cs][offset] = value
                for offset in (undefined or [set()] * NUM_CS)[cs]:
                    self.initial[cs][offset] = UNDEFINED
            else:
                for offset, entries in self.history[cs].items():
                    candidates = {entry.value for entry in entries}
                    initial = self.initial_value(cs, offset)
                    if initial is None:
                        self.initial[cs][offset] = UNDEFINED
                        continue
                    if isinstance(initial, frozenset):
                        candidates |= initial
                    else:
                        candidates.add(initial)
                    self.initial[cs][offset] = frozenset(candidates)
            self.history[cs] = {}
        self.writes = {}
        self.cfg = reset_config()
        for device in self.devices:
            if device.power == POWER_ACTIVE:
                device.power = POWER_UNKNOWN


class Scoreboard:
    """Matches port and PHY events to the model and collects every mismatch."""

    def __init__(self, model=None, log=None, max_errors=50):
        self.model = model or ControllerModel()
        self.regs = RegisterModel()
        self.log = log
        self.errors = []
        self.max_errors = max_errors
        self.cycle = 0
        self.sys_aw_waiting_data = deque()
        self.sys_w_early = deque()
        self.sys_writes = {}  # id -> deque of WriteTxn awaiting B
        self.sys_reads = {}  # id -> deque of ReadTxn
        self.sys_r_open = None
        self.xip_reads = deque()
        self.completed_reads = []
        self.device_fifo = [dict() for _ in range(NUM_CS)]  # offset -> deque of (seq, value)
        self.phy_memory = [dict() for _ in range(NUM_CS)]
        self.phy_attached = False
        self.phy_bursts = [[] for _ in range(NUM_CH)]
        self.xip_lines = [set() for _ in range(NUM_CS)]  # device offsets of every line XIP asked for
        self.lead_bursts = 0  # linear reads that started at a resume's lead
        self.strict_resume = False  # a read that starts ahead of where the last one stopped is its resume
        self.read_count = 0
        self.write_count = 0
        self.apb_count = 0
        self.race_outcomes = {}  # (port, old/new/mixed) -> reads that overlapped a write in flight
        self.peak = {"sys reads": 0, "sys writes": 0, "xip reads": 0}  # most transactions outstanding

    def error(self, text):
        if len(self.errors) < self.max_errors:
            self.errors.append(f"cycle {self.cycle}: {text}")
            if self.log:
                self.log.error("scoreboard: cycle %d: %s", self.cycle, text)

    # SYSTEM WRITE CHANNELS
    def sys_aw(self, cycle, wid, addr, length, size, burst):
        self.cycle = cycle
        txn = self.model.new_write(wid, addr, length, size, burst, cycle)
        outstanding = sum(len(q) for q in self.sys_writes.values())
        if outstanding >= MAX_SYS_WRITES:
            self.error(f"system port accepted a write with {MAX_SYS_WRITES} already outstanding")
        self.sys_writes.setdefault(wid, deque()).append(txn)
        self.peak["sys writes"] = max(self.peak["sys writes"], outstanding + 1)
        self.sys_aw_waiting_data.append(txn)
        while self.sys_w_early and self.sys_aw_waiting_data:
            self._take_w(*self.sys_w_early.popleft())
        return txn

    def sys_w(self, cycle, data, strb, last):
        self.cycle = cycle
        if not self.sys_aw_waiting_data:
            self.error("W beat accepted before the AW of its write")
            self.sys_w_early.append((cycle, data, strb, last))
            return
        self._take_w(cycle, data, strb, last)

    def _take_w(self, cycle, data, strb, last):
        txn = self.sys_aw_waiting_data[0]
        index = len(txn.beats)
        for cs, offset, value in self.model.write_beat(txn, data, strb, cycle):
            self.device_fifo[cs].setdefault(offset, deque()).append((txn.seq, value))
        if bool(last) != (index == txn.length):
            self.error(f"write {txn.addr:#x} id {txn.wid}: WLAST {int(last)} on beat {index} of {txn.length + 1}")
        if index >= txn.length:
            txn.t_last_w = cycle
            self.sys_aw_waiting_data.popleft()

    def sys_b(self, cycle, bid, resp):
        self.cycle = cycle
        queue = self.sys_writes.get(bid)
        if not queue:
            self.error(f"B with id {bid} and no write outstanding")
            return
        txn = queue.popleft()
        if txn.t_last_w is None:
            self.error(f"write {txn.addr:#x} id {bid}: B before its last W beat")
        if resp != txn.resp:
            self.error(
                f"write {txn.addr:#x} id {bid} len {txn.length} burst {txn.burst}: "
                f"BRESP {RESP_NAMES[resp]}, expected {RESP_NAMES[txn.resp]}"
            )
        self.model.write_done(txn, cycle)
        self.write_count += 1
        if self.write_count % 256 == 0:
            self.model.prune(self.oldest_t_ar())

    # READ CHANNELS
    def sys_ar(self, cycle, rid, addr, length, size, burst):
        self.cycle = cycle
        txn = self.model.new_read("sys", rid, addr, length, size, burst, cycle)
        outstanding = sum(len(q) for q in self.sys_reads.values())
        if outstanding >= MAX_SYS_READS:
            self.error(f"system port accepted a read with {MAX_SYS_READS} already outstanding")
        self.sys_reads.setdefault(rid, deque()).append(txn)
        self.peak["sys reads"] = max(self.peak["sys reads"], outstanding + 1)
        return txn

    def xip_ar(self, cycle, rid, addr, length, size, burst):
        self.cycle = cycle
        txn = self.model.new_read("xip", rid, addr, length, size, burst, cycle)
        if len(self.xip_reads) >= MAX_XIP_READS:
            self.error(f"XIP port accepted a read with {MAX_XIP_READS} already outstanding")
        self.xip_reads.append(txn)
        self.peak["xip reads"] = max(self.peak["xip reads"], len(self.xip_reads))
        if txn.cs is not None:
            low, high = self._device_span(txn)
            self.xip_lines[txn.cs].update(range(low, high, XIP_LINE))
        return txn

    def _device_span(self, txn):
        """Device bytes a read may fetch: its byte range, its wrap container, or its whole XIP lines."""
        start, count, container = byte_range(txn.addr, txn.length, txn.size, txn.burst)
        low = self.model.cfg[txn.cs].offset(start)
        if container:
            low &= ~(container - 1)
            count = container
        high = low + count
        if txn.port == "xip":
            low &= ~(XIP_LINE - 1)
            high = -(-high // XIP_LINE) * XIP_LINE
        return low, high

    def reads_waiting(self, cs):
        """Outstanding reads of a CS."""
        reads = [txn for queue in self.sys_reads.values() for txn in queue] + list(self.xip_reads)
        return [txn for txn in reads if txn.cs == cs]

    def read_targets(self, cs):
        """Device byte ranges of a CS that outstanding reads wait for."""
        return [self._device_span(txn) for txn in self.reads_waiting(cs)]

    def prefetch_line(self, cs, offset):
        """A line fill or prefetch may read the line of ``offset`` at any time when XIP has asked for it or for
        one of the XIP_PREFETCH_MAX lines before it."""
        line = offset & ~(XIP_LINE - 1)
        return any(line - k * XIP_LINE in self.xip_lines[cs] for k in range(XIP_PREFETCH_MAX + 1))

    def sys_r(self, cycle, rid, data, resp, last):
        self.cycle = cycle
        queue = self.sys_reads.get(rid)
        if not queue:
            self.error(f"sys R with id {rid} and no read outstanding")
            return
        if self.sys_r_open is not None and self.sys_r_open != rid:
            self.error(f"sys R id {rid} interleaved into the burst of id {self.sys_r_open}")
        self.sys_r_open = None if last else rid
        self._read_beat(queue, data, resp, last, cycle)

    def xip_r(self, cycle, rid, data, resp, last):
        self.cycle = cycle
        if not self.xip_reads:
            self.error(f"xip R with id {rid} and no read outstanding")
            return
        if self.xip_reads[0].rid != rid:
            self.error(f"xip R id {rid}, expected {self.xip_reads[0].rid} (AR order)")
        self._read_beat(self.xip_reads, data, resp, last, cycle)

    def _read_beat(self, queue, data, resp, last, cycle):
        txn = queue[0]
        index = txn.beat
        for problem in self.model.check_read_beat(txn, data, resp, cycle):
            self.error(problem)
        if bool(last) != (index == txn.length):
            self.error(f"{txn.port} read {txn.addr:#x} id {txn.rid}: RLAST {int(last)} on beat {index} of {txn.length + 1}")
        if last or index >= txn.length:
            queue.popleft()
            self.completed_reads.append(txn)
            self.read_count += 1
            if txn.sides:
                sides = {side for side, _address in txn.sides.values()}
                outcome = sides.pop() if len(sides) == 1 else "mixed"
                self.race_outcomes[(txn.port, outcome)] = self.race_outcomes.get((txn.port, outcome), 0) + 1

    # APB
    def apb(self, cycle, address, write, wdata, strb, rdata, slverr):
        self.cycle = cycle
        self.apb_count += 1
        if write:
            enabled = [cs for cs in range(NUM_CS) if self.model.cfg[cs].enabled]
            allowed = self.regs.write(address, wdata, strb, slverr, enabled)
            if slverr not in allowed:
                self.error(f"APB write {address:#06x} = {wdata:#010x}: PSLVERR {slverr}, expected {sorted(allowed)}")
            return
        allowed, value, mask = self.regs.read(address)
        if slverr not in allowed:
            self.error(f"APB read {address:#06x}: PSLVERR {slverr}, expected {sorted(allowed)}")
        elif rdata is None or (rdata ^ value) & mask:
            shown = "X" if rdata is None else f"{rdata:#010x}"
            self.error(f"APB read {address:#06x}: {shown}, expected {value:#010x} under mask {mask:#010x}")
        if rdata is not None:
            self.regs.observed(address, rdata)

    # DEVICE SIDE
    def phy_write_byte(self, cycle, cs, offset, value):
        self.phy_memory[cs][offset] = value
        fifo = self.device_fifo[cs].get(offset)
        if not fifo:
            self.error(f"PHY wrote cs {cs} offset {offset:#x} = {value:#04x} with no write owed")
            return
        seq, expected = fifo.popleft()
        if not fifo:
            del self.device_fifo[cs][offset]
        if value != expected:
            self.error(f"PHY wrote cs {cs} offset {offset:#x} = {value:#04x}, expected {expected:#04x} (write {seq})")

    def phy_burst(self, channel, burst):
        self.phy_bursts[channel].append(burst)

    def outstanding(self):
        reads = sum(len(q) for q in self.sys_reads.values()) + len(self.xip_reads)
        writes = sum(len(q) for q in self.sys_writes.values())
        return reads, writes

    def oldest_t_ar(self):
        times = [q[0].t_ar for q in self.sys_reads.values() if q]
        if self.xip_reads:
            times.append(self.xip_reads[0].t_ar)
        return min(times) if times else self.cycle

    def owed_device_bytes(self):
        return sum(len(fifo) for per_cs in self.device_fifo for fifo in per_cs.values())

    def final_check(self, expect_device=True):
        reads, writes = self.outstanding()
        if reads:
            self.error(f"{reads} reads never completed")
        if writes:
            self.error(f"{writes} writes never got B")
        if self.sys_aw_waiting_data:
            self.error(f"{len(self.sys_aw_waiting_data)} writes never got all W beats")
        if expect_device and self.phy_attached:
            owed = self.owed_device_bytes()
            if owed:
                self.error(f"{owed} written bytes never reached a device")
        return self.errors

    def reset(self):
        """Controller reset: transactions in flight are dropped, devices keep what the PHY wrote."""
        undefined = [set(per_cs) for per_cs in self.device_fifo]
        self.model.reset(self.phy_memory if self.phy_attached else None, undefined)
        self.regs.reset()
        self.sys_r_open = None
        self.sys_aw_waiting_data.clear()
        self.sys_w_early.clear()
        self.sys_writes.clear()
        self.sys_reads.clear()
        self.xip_reads.clear()
        self.xip_lines = [set() for _ in range(NUM_CS)]
        self.device_fifo = [dict() for _ in range(NUM_CS)]
