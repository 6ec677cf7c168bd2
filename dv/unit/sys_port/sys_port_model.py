BURST_FIXED = 0
BURST_INCR = 1
BURST_WRAP = 2

OKAY = 0
SLVERR = 2
DECERR = 3

WORD = 8
CHUNK = 512
PAGE = 4096

PATH_CH0 = 0
PATH_CH1 = 1
PATH_ERR = 2


class Region:
    def __init__(self, base, size, cs, ok=True, read_err=False):
        self.base = base
        self.size = size
        self.cs = cs
        self.ok = ok
        self.read_err = read_err

    def hit(self, addr):
        return self.base <= addr < self.base + self.size


class RegionTable:
    """Chip-select lookup: the lowest matching region wins."""

    def __init__(self, regions):
        self.regions = list(regions)

    def lookup(self, addr):
        for region in self.regions:
            if region.hit(addr):
                return region
        return None


def range_walk(start, count, wrap_lg):
    """Byte addresses of a range in transfer order."""
    if wrap_lg == 0:
        return list(range(start, start + count))
    container = 1 << wrap_lg
    base = start & ~(container - 1)
    return [base + ((start - base + k) % container) for k in range(count)]


def group_words(walk):
    """Split a byte walk into buffer words: a new word whenever the 8-byte word changes."""
    words = []
    for addr in walk:
        if words and words[-1][-1] // WORD == addr // WORD:
            words[-1].append(addr)
        else:
            words.append([addr])
    return words


def range_words(start, count, wrap_lg):
    return group_words(range_walk(start, count, wrap_lg))


class Burst:
    def __init__(self, ident, addr, length, size, burst):
        self.ident = ident
        self.addr = addr
        self.length = length  # AxLEN, beats minus one
        self.size = size
        self.burst = burst

    @property
    def beats(self):
        return self.length + 1

    @property
    def nbytes(self):
        return 1 << self.size

    def legal(self):
        if self.burst not in (BURST_INCR, BURST_WRAP) or self.size > 3:
            return False
        if self.burst == BURST_WRAP:
            return self.beats in (2, 4, 8, 16) and self.addr % self.nbytes == 0
        first = self.addr & ~(self.nbytes - 1)
        return (first % PAGE) + self.beats * self.nbytes <= PAGE

    def response(self, table):
        region = table.lookup(self.addr)
        if region is None:
            return DECERR
        if not self.legal() or not region.ok:
            return SLVERR
        return OKAY

    def path(self, table):
        if self.response(table) != OKAY:
            return PATH_ERR
        return table.lookup(self.addr).cs >> 1

    def beat_addr(self, i):
        nb = self.nbytes
        if self.burst == BURST_WRAP:
            container = self.beats * nb
            base = self.addr - self.addr % container
            return base + (self.addr - base + i * nb) % container
        if i == 0:
            return self.addr
        return (self.addr & ~(nb - 1)) + i * nb

    def beat_lanes(self, i):
        addr = self.beat_addr(i)
        top = (addr & ~(self.nbytes - 1)) % WORD + self.nbytes
        return list(range(addr % WORD, top))

    def byte_range(self):
        """(start, count, wrap log2) handed to the decoder."""
        if self.burst == BURST_WRAP:
            container = self.beats * self.nbytes
            if container <= WORD:
                return self.addr & ~(container - 1), container, 0
            return self.addr, container, container.bit_length() - 1
        first = self.addr & ~(self.nbytes - 1)
        return self.addr, first + self.beats * self.nbytes - self.addr, 0

    def words(self):
        return range_words(*self.byte_range())

    def chunks(self):
        start, count, wrap_lg = self.byte_range()
        if wrap_lg:
            return [(start, count, wrap_lg)]
        out = []
        end = start + count
        while start < end:
            stop = min(end, (start // CHUNK + 1) * CHUNK)
            out.append((start, stop - start, 0))
            start = stop
        return out

    def beat_words(self):
        """Buffer word index that carries each beat."""
        start, count, wrap_lg = self.byte_range()
        words = self.words()
        if len(words) == 1:
            return [0] * self.beats
        owner = []
        pos = 0
        index = {}
        for w, word in enumerate(words):
            for _ in word:
                index[pos] = w
                pos += 1
        pos = 0
        for i in range(self.beats):
            owner.append(index[pos])
            pos += len(self.beat_lanes(i))
        return owner

    def __repr__(self):
        kind = {0: "FIXED", 1: "INCR", 2: "WRAP"}.get(self.burst, "RSVD")
        return f"{kind}(id={self.ident} addr={self.addr:#x} len={self.length} size={self.size})"


class WriteBurst(Burst):
    """A write burst with its beats: data and strobes per beat."""

    def __init__(self, ident, addr, length, size, burst, data, strb):
        super().__init__(ident, addr, length, size, burst)
        self.data = data
        self.strb = strb

    def byte_map(self):
        """Address -> (byte, written) over every byte of every beat's lanes."""
        out = {}
        for i in range(self.beats):
            base = self.beat_addr(i) & ~(WORD - 1)
            for lane in self.beat_lanes(i):
                byte = (self.data[i] >> (8 * lane)) & 0xFF
                out[base + lane] = (byte, bool((self.strb[i] >> lane) & 1))
        return out

    def packed_words(self):
        """Expected buffer words as (data, strobes), unwritten bytes as zero."""
        bmap = self.byte_map()
        out = []
        for word in self.words():
            data = 0
            strb = 0
            for addr in word:
                byte, written = bmap[addr]
                if written:
                    data |= byte << (8 * (addr % WORD))
                    strb |= 1 << (addr % WORD)
            out.append((data, strb))
        return out

    def apply(self, memory):
        for addr, (byte, written) in self.byte_map().items():
            if written:
                memory[addr] = byte


class OpenTransactions:
    """Accepted work the port still owes, which decides its idle output.

    A read is open from its AR handshake to its last R beat and a write from its AW handshake
    to its B. W data is owed from the AW handshake to the WLAST beat, and W data taken ahead
    of its AW counts as owed too. Counts move at the clock edge of each handshake, so the
    port reads idle in the cycle after the edge that left nothing open.
    """

    def __init__(self):
        self.reads = 0
        self.writes = 0
        self.data_owed = 0

    def edge(self, ar=False, aw=False, wlast=False, rlast=False, b=False):
        """Apply the handshakes sampled at one clock edge."""
        self.reads += int(ar) - int(rlast)
        self.writes += int(aw) - int(b)
        self.data_owed += int(aw) - int(wlast)

    def idle(self):
        return self.reads == 0 and self.writes == 0 and self.data_owed == 0
