"""Reference model of the channel scheduler: queue order, hazards, piece splitting and chaining.

The model walks transaction bytes one at a time (wrap order for wraps) and counts buffer words
by the packing rule, so it shares no arithmetic with the design.
"""

CA_PERIODS_MAX = 4
TAIL_PERIODS = 1
BUF_WORDS = 128

RD, WR, PAT, REG, WAKE, SKIP = range(6)
DEST_RBUF, DEST_XIP, DEST_CMP, DEST_NONE = range(4)
CPL_OK, CPL_CUT, CPL_TIMEOUT = range(3)
SRC_SYS, SRC_XIP_FILL, SRC_XIP_PF = range(3)
TMPL_RD, TMPL_WR, TMPL_WRAP_RD, TMPL_WRAP_WR = range(4)
KIND_NAMES = {RD: "RD", WR: "WR", PAT: "PAT", REG: "REG", WAKE: "WAKE", SKIP: "SKIP"}


class ModelError(AssertionError):
    pass


def check(cond, msg):
    if not cond:
        raise ModelError(msg)


class CsConfig:
    def __init__(self, lat=6, wrap_mode=0, wrap_lg=5, ck_div=0, page_lg=10, cs_max=1333):
        self.lat = lat
        self.wrap_mode = wrap_mode
        self.wrap_lg = wrap_lg
        self.ck_div = ck_div
        self.page_lg = page_lg
        self.cs_max = cs_max

    def burst_bytes(self):
        """Data bytes one CS# assertion may carry, counted from its even start."""
        periods = self.cs_max >> (1 + self.ck_div)
        data = periods - (CA_PERIODS_MAX + 2 * self.lat + TAIL_PERIODS)
        return 2 * data if data > 0 else 2


class Entry:
    def __init__(self, uid, write, src, tag, cs, addr, count, wrap_lg, dev_wrap):
        self.uid = uid
        self.write = write
        self.src = src
        self.tag = tag
        self.cs = cs
        self.addr = addr
        self.count = count
        self.wrap_lg = wrap_lg
        self.dev_wrap = dev_wrap
        self.issued = 0  # next byte offset to issue
        self.delivered = 0  # bytes completed in order (reads)
        self.started = False
        self.failed = False
        self.done = False
        self.pieces = []

    def byte_addr(self, off):
        if self.wrap_lg:
            size = 1 << self.wrap_lg
            base = self.addr & ~(size - 1)
            return base + ((self.addr - base + off) % size)
        return self.addr + off

    def span(self):
        if self.wrap_lg:
            size = 1 << self.wrap_lg
            base = self.addr & ~(size - 1)
            return base, base + size - 1
        return self.addr, self.addr + self.count - 1

    def overlaps(self, other):
        if self.cs != other.cs:
            return False
        lo, hi = self.span()
        olo, ohi = other.span()
        return lo <= ohi and olo <= hi

    def words(self, off, n):
        """Buffer words touched by bytes off..off+n-1: a new word whenever the 8-byte word changes."""
        count = 0
        prev = None
        for k in range(off, off + n):
            word = self.byte_addr(k) >> 3
            if word != prev:
                count += 1
            prev = word
        return count

    def max_bytes_for_words(self, off, limit):
        count = 0
        prev = None
        n = 0
        for k in range(off, self.count):
            word = self.byte_addr(k) >> 3
            if word != prev:
                if count == limit:
                    break
                count += 1
            prev = word
            n += 1
        return n

    def dest(self):
        if self.write:
            return DEST_NONE
        return DEST_RBUF if self.src == SRC_SYS else DEST_XIP

    def __repr__(self):
        kind = "W" if self.write else "R"
        return f"{kind}{self.uid}(cs{self.cs} 0x{self.addr:x}+{self.count} w{self.wrap_lg})"


class Burst:
    def __init__(self, cs, write, dev_wrap, next_addr, room, maint=False, entry=None, entry_done=True):
        self.cs = cs
        self.write = write
        self.dev_wrap = dev_wrap
        self.next_addr = next_addr
        self.room = room
        self.maint = maint
        self.entry = entry  # entry of the running piece
        self.entry_done = entry_done  # the running piece is the last of its entry

    def may_follow(self, entry):
        """Pieces of one entry run before any later entry of the same direction starts."""
        return entry is self.entry or self.entry_done


class SchedModel:
    def __init__(self, cfg):
        self.cfg = cfg  # list of two CsConfig
        self.queue = []
        self.uid = 0
        self.burst = None
        self.outstanding = []  # read-class ops awaiting completion, in issue order
        self.log = []
        self.completed = []
        self.hold = False
        self.block = 0

    # QUEUE
    def enqueue(self, write, src, tag, cs, addr, length, wrap_lg):
        cfg = self.cfg[cs]
        dev_wrap = bool(wrap_lg) and cfg.wrap_mode and cfg.wrap_lg == wrap_lg
        entry = Entry(self.uid, write, src, tag, cs, addr, length + 1, wrap_lg, dev_wrap)
        self.uid += 1
        self.queue.append(entry)
        return entry

    def pending(self, write):
        return [e for e in self.queue if e.write == write and e.issued < e.count]

    def blocked(self, entry):
        """An older conflicting entry that this one must wait for, or None."""
        for other in self.queue:
            if other is entry:
                return None
            if other.write != entry.write and other.overlaps(entry):
                return other
        raise ModelError(f"{entry} not in queue")

    # TRAFFIC STOPS
    def set_stops(self, hold, block):
        """The hold and the per-CS block as the scheduler sees them in this cycle."""
        self.hold = bool(hold)
        self.block = block

    def stopped(self, cs):
        return self.hold or bool((self.block >> cs) & 1)

    def stuck(self):
        """Queued entries that cannot finish while the stops stay as they are.

        An entry of a stopped CS waits, and so does every later entry of its
        direction (one head per direction) and every entry that waits for it.
        """
        stuck = []
        for k, entry in enumerate(self.queue):
            older = self.queue[:k]
            behind = any(e in stuck and e.write == entry.write for e in older)
            waits = any(e in stuck and e.write != entry.write and e.overlaps(entry) for e in older)
            if (self.stopped(entry.cs) and entry.issued < entry.count) or behind or waits:
                stuck.append(entry)
        return stuck

    # OPS
    def piece_limits(self, entry, chain):
        cfg = self.cfg[entry.cs]
        off = entry.issued
        addr = entry.byte_addr(off)
        limits = {"entry": entry.count - off}
        if not entry.dev_wrap:
            page = 1 << cfg.page_lg
            limits["page"] = page - (addr % page)
            if entry.wrap_lg:
                size = 1 << entry.wrap_lg
                limits["wrap"] = size - (addr % size)
        if chain:
            limits["cs"] = self.burst.room
        else:
            limits["cs"] = cfg.burst_bytes() - (addr & 1)
        limits["words"] = entry.max_bytes_for_words(off, BUF_WORDS)
        return limits

    def on_op(self, op, rb_free_now, rb_recent, burst_open):
        """Check one accepted op against the model; returns the entry it belongs to (or None)."""
        self.log.append(op)
        kind = op["kind"]
        if op.get("maint"):
            check(not op["chain"], "maintenance op chained")
            check(not burst_open, "maintenance op while a burst is open")
            self.burst = Burst(op["cs"], False, False, 0, 0, maint=True)
            if kind == PAT:
                self.outstanding.append({"entry": None, "op": op})
            return None

        check(kind in (RD, WR, SKIP), f"unexpected op kind {kind}")
        write = kind == WR
        cands = self.pending(write)
        check(cands, f"{KIND_NAMES[kind]} op at 0x{op['addr']:x} but no pending entry: {self.queue}")
        entry = cands[0]
        blocker = self.blocked(entry)
        check(blocker is None, f"{entry} issued while it waits for {blocker}")
        cfg = self.cfg[entry.cs]
        off = entry.issued
        if self.stopped(entry.cs):
            check(not op["chain"], f"{entry}: chained while its CS is stopped")
            check(op.get("shown_before"), f"{entry}: op started while its CS is stopped")

        # fields
        exp_kind = SKIP if entry.failed else (WR if write else RD)
        check(kind == exp_kind, f"{entry}: kind {KIND_NAMES[kind]} expected {KIND_NAMES[exp_kind]}")
        check(op["cs"] == entry.cs, f"{entry}: cs {op['cs']}")
        addr = entry.byte_addr(off)
        check(op["addr"] == addr, f"{entry}: addr 0x{op['addr']:x} expected 0x{addr:x} (offset {off})")
        if entry.dev_wrap:
            exp_tmpl = TMPL_WRAP_WR if write else TMPL_WRAP_RD
        else:
            exp_tmpl = TMPL_WR if write else TMPL_RD
        check(op["tmpl"] == exp_tmpl, f"{entry}: template {op['tmpl']} expected {exp_tmpl}")
        check(op["dest"] == entry.dest(), f"{entry}: dest {op['dest']}")
        check(op["tag"] == entry.tag, f"{entry}: tag {op['tag']}")
        check(op["first"] == (not entry.started), f"{entry}: first flag {op['first']}")

        # chaining
        if op["chain"]:
            b = self.burst
            check(burst_open and b is not None, f"{entry}: chained with no open burst")
            check(not b.maint, f"{entry}: chained onto a maintenance op")
            check(b.cs == entry.cs and b.write == write, f"{entry}: chained across CS or direction")
            check(kind != SKIP, f"{entry}: skip chained")
            check(not b.dev_wrap and not entry.dev_wrap, f"{entry}: chain into or out of a wrap command")
            check(addr == b.next_addr, f"{entry}: chain at 0x{addr:x}, burst ends before 0x{b.next_addr:x}")
            check(addr % 2 == 0, f"{entry}: chain joins on odd byte 0x{addr:x}")
            check(addr % (1 << cfg.page_lg) != 0, f"{entry}: chain across the page boundary 0x{addr:x}")
            check(b.may_follow(entry), f"{entry}: chained while {b.entry} has pieces left")

        # length
        n = op["len"] + 1
        limits = self.piece_limits(entry, op["chain"])
        bound = min(limits.values())
        words = entry.words(off, n)
        uses_rbuf = entry.dest() == DEST_RBUF
        check(n <= bound, f"{entry}: piece of {n} bytes at offset {off} over limits {limits}")
        if n < bound:
            check(uses_rbuf, f"{entry}: piece of {n} bytes shorter than limits {limits}")
            fits = [v for v in rb_recent if words <= v < entry.words(off, n + 1)]
            check(fits, f"{entry}: piece of {n} bytes ({words} words) is not the read-buffer bound "
                        f"of any recent rb_free {sorted(set(rb_recent))}, limits {limits}")
        exp_rsv = words if uses_rbuf else 0
        check(op["rsv"] == exp_rsv, f"{entry}: reservation {op['rsv']} expected {exp_rsv}")
        check(exp_rsv <= rb_free_now, f"{entry}: reservation {exp_rsv} over rb_free {rb_free_now}")
        last = off + n == entry.count
        check(op["last"] == last, f"{entry}: last flag {op['last']} expected {last}")

        # progress
        entry.started = True
        entry.issued = off + n
        piece = {"entry": entry, "op": op, "off": off, "n": n}
        entry.pieces.append((off, n, op["chain"]))
        if op["chain"]:
            self.burst.next_addr = addr + n
            self.burst.room -= n
            self.burst.entry = entry
            self.burst.entry_done = last
        elif kind == SKIP:
            self.burst = Burst(entry.cs, False, False, -1, 0, maint=True)
        else:
            self.burst = Burst(entry.cs, write, entry.dev_wrap, addr + n, cfg.burst_bytes() - (addr & 1) - n,
                               entry=entry, entry_done=last)
        if write:
            if last:
                entry.done = True
                self.queue.remove(entry)
                self.completed.append(entry)
        else:
            self.outstanding.append(piece)
        return entry

    def chain_allowed(self, write):
        """Whether the model would accept a chained piece now (used for directed expectations)."""
        b = self.burst
        if b is None or b.maint or b.write != write:
            return False
        cands = self.pending(write)
        if not cands:
            return False
        entry = cands[0]
        if self.blocked(entry) is not None or entry.failed or entry.dev_wrap or b.dev_wrap:
            return False
        if self.stopped(entry.cs):
            return False
        if not b.may_follow(entry):
            return False
        addr = entry.byte_addr(entry.issued)
        page = 1 << self.cfg[entry.cs].page_lg
        return (entry.cs == b.cs and addr == b.next_addr and addr % 2 == 0 and addr % page != 0
                and b.room > 0)

    # COMPLETIONS
    def on_cpl(self, status, nbytes):
        check(self.outstanding, "completion with no read piece outstanding")
        piece = self.outstanding.pop(0)
        entry = piece["entry"]
        if entry is None:
            return None
        n, off = piece["n"], piece["off"]
        if status == CPL_OK:
            got = n
        elif status == CPL_CUT:
            check(nbytes <= n, f"{entry}: cut reports {nbytes} of {n} bytes")
            got = nbytes
        else:
            got = n
            entry.failed = True
        if got:
            check(off == entry.delivered, f"{entry}: piece at offset {off} completes with "
                                          f"{entry.delivered} delivered")
            entry.delivered += got
        if got < n:
            entry.issued = min(entry.issued, off + got)
        if entry.delivered == entry.count:
            check(not any(p["entry"] is entry for p in self.outstanding),
                  f"{entry}: complete with pieces outstanding")
            entry.done = True
            self.queue.remove(entry)
            self.completed.append(entry)
        return entry

    def idle(self):
        return not self.queue and not self.outstanding
