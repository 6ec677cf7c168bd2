from dataclasses import dataclass, field

from model.tlm import lead_bytes

CA_PERIODS = 3  # six CA beats of the project's templates
CA_PERIODS_MAX = 4
TAIL_PERIODS = 1


@dataclass
class Limits:
    """Settings of one CS that the read path of a page-end read depends on."""

    period: int  # K, clk cycles per CK period
    lat: int
    cs_max: int
    timeout: int
    page_lg: int
    rx_delay: int
    lead: int = None
    decision_lag: int = None  # taken from the lead when not given
    tail_waits: bool = False  # the period past the page end waits until no word is in flight

    def __post_init__(self):
        if self.lead is None:
            self.lead = lead_bytes(self.rx_delay, self.period == 4)
        if self.decision_lag is None:
            self.decision_lag = self.lead // 2 - 1

    @property
    def data_limit(self):
        """D, data periods of a limit-sized burst by the splitting rule."""
        return (self.cs_max >> (self.period // 2)) - (CA_PERIODS_MAX + 2 * self.lat + TAIL_PERIODS)

    @property
    def slots(self):
        """Data period slots, held ones included, that a burst has before the CS# limit cuts it."""
        return (self.cs_max - 1) // self.period - CA_PERIODS - 2 * self.lat

    @property
    def lag(self):
        """Slots from a period to the first period decision that knows its word.

        G is the smallest lead with which a resume that pauses right after its first data beat never holds.
        The decision of slot j then sees the word of slot 0 (one byte) and counts lag - 1 words in flight as
        two bytes each, so 1 + 2 * (lag - 1) + 2 <= G, and G = 2 * lag + 2 for the longest lag it covers."""
        return self.decision_lag

    @property
    def hold_lag(self):
        """Slots from the last period in flight to the first period boundary three or more cycles after its
        word came back, where a hold ends at the latest."""
        return -(-(self.rx_delay + 3) // self.period)

    def page_end(self, offset):
        return ((offset >> self.page_lg) + 1) << self.page_lg


@dataclass
class Burst:
    start: int
    low: int  # first byte of the burst's own piece range
    high: int  # last byte of the piece
    resume: bool
    periods: int = 0
    held: int = 0
    span: int = 0  # slots up to the last period, held ones included
    delivered: int = 0  # device bytes the burst read, from its start
    brought: bool = False  # a word brought a byte of the piece range
    longest_run: int = 0  # returned words in a row without a byte, not counting a carried count
    count: int = 0  # timeout count at the end
    timed_out: bool = False

    @property
    def end(self):
        return self.start + self.delivered

    @property
    def short(self):
        return not self.timed_out and self.end <= self.high


@dataclass
class ReadOutcome:
    bursts: list = field(default_factory=list)
    timed_out: bool = False
    promised: bool = False
    reason: str = ""


class PageEndReference:
    """Page-end reads under the rules of Data phase and Read data window and timeout, against a device
    that pauses RWDS for ``pause`` beats once ``after`` data beats of a read burst are out.

    Each burst is run slot by slot. A slot emits a period when the burst owes two bytes or more (words in
    flight counted as two bytes), or, for a resume burst with a byte of its piece missing, when the device
    would stay in the page even if every word in flight brought two bytes. A resume that cannot emit
    holds while a word is in flight. The one period that reads past the page goes out when the page's
    last byte is owed and is the burst's last, and the page has room for that byte alone, either once no
    word is in flight (``tail_waits``) or counting every word in flight as two bytes. A first burst that
    cannot emit ends. Every burst ends at the CS# limit. A resume starts at the lead S = E + 1 - G when
    its first missing byte M is at or past S, and at M's word otherwise. Returned words run the timeout
    count. A resume that follows a resume which ended short without a byte of its range carries the count
    on and takes no lead.

    A read is promised when both of these hold:

    * no burst of the read sees TIMEOUT returned words in a row that bring no byte, its own count without
      a carried one (every pause shorter than TIMEOUT words);
    * every resume the read needs carries all remaining bytes of its piece within the CS# limit, held
      slots included (a resume with its lead and its pause fits the limit).

    The device repeats its pause in every burst, so the second condition makes every resume the last one
    of its piece and no count is ever carried, and the read completes with OKAY. A resume may take the
    read's next piece on when the chaining rules allow it, and it must then carry that piece too. The read
    is therefore run once with every such piece taken on and once with none, and it is promised only when
    both runs meet the conditions.

    For a resume at its lead that pauses ``p`` beats right after its first data beat, the slots up to its
    last period come to G / 2 + ceil(p / 2). With ``tail_waits`` an odd ``p`` takes Q - 1 more, with
    Q = ceil((R + 3) / K), because the period that brings the page's last byte waits for the hold to end.
    The limit gives (CS_MAX - 1) // K - 3 - 2 * LAT slots. The customer's read (G = 16, p = 18, 17 slots
    at CS_MAX 66) meets it with no slot to spare. Reads that miss a condition may still complete, because
    a resume that the limit cuts after a byte of its range restarts the count.
    """

    def __init__(self, limits, after, pause):
        self.limits = limits
        self.after = after
        self.pause = pause

    def beat_byte(self, start, beat):
        """Device byte of a data beat of a burst from ``start``, None in the pause."""
        if beat < self.after:
            return start + beat
        if beat < self.after + self.pause:
            return None
        return start + beat - self.pause

    def bytes_in(self, start, words):
        return sum(self.beat_byte(start, beat) is not None for beat in range(2 * words))

    def pieces(self, low, end):
        """Pieces of the device range [low, end) split at page ends and at 2 * D bytes from each even start."""
        limits = self.limits
        pieces = []
        while low < end:
            stop = min(end, limits.page_end(low), (low & ~1) + 2 * limits.data_limit)
            pieces.append((low, stop - 1))
            low = stop
        return pieces

    def resume_start(self, missing):
        limits = self.limits
        return min(missing & ~1, limits.page_end(missing) - limits.lead)

    def run_burst(self, burst, carry):
        limits = self.limits
        start, high = burst.start, burst.high
        page_end = limits.page_end(start)
        emitted = []
        slot = 0
        while slot < limits.slots:
            known = sum(1 for cycle in emitted if cycle + limits.lag <= slot)
            received = self.bytes_in(start, known)
            if start + received > high:
                break
            flying = len(emitted) - known
            position = start + received + 2 * flying
            owed = (high | 1) + 1 - position
            emit = owed >= 2 or (owed == 1 and high & 1 and position + 1 < page_end)
            if burst.resume and position + 2 <= page_end:
                emit = True
            if burst.resume and not limits.tail_waits and position + 1 == page_end and high == page_end - 1:
                emit = True
            if not emit and burst.resume:
                if flying or emitted and slot < emitted[-1] + limits.hold_lag:
                    burst.held += 1
                    slot += 1
                    continue
                emit = position == page_end - 1 and high == page_end - 1
            if not emit:
                break
            emitted.append(slot)
            slot += 1
        burst.periods = len(emitted)
        burst.span = emitted[-1] + 1 if emitted else 0
        burst.delivered = self.bytes_in(start, len(emitted))

        # TIMEOUT COUNT
        count, run = carry, 0
        received_to = start
        for word in range(len(emitted)):
            if received_to > high:
                break
            beats = [self.beat_byte(start, 2 * word + k) for k in range(2)]
            present = [b for b in beats if b is not None]
            if present:
                received_to = max(present) + 1
            if any(burst.low <= b <= high for b in present):
                count = run = 0
                burst.brought = True
            elif not present:
                count += 1
                run += 1
                burst.longest_run = max(burst.longest_run, run)
                if count >= limits.timeout:
                    burst.timed_out = True
                    break
        burst.count = count
        return burst

    def chains(self, start, previous, following):
        """Whether a burst from ``start`` that carries the piece ``previous`` may take ``following`` on
        without raising CS#."""
        limits = self.limits
        low, high = following
        return (low == previous[1] + 1 and not low & 1 and low % (1 << limits.page_lg)
                and high + 1 - start <= 2 * limits.data_limit)

    def run_once(self, offset, length, chain):
        outcome = ReadOutcome()
        pieces = self.pieces(offset, offset + length)
        index, missing, resume, carry = 0, offset, False, 0
        carry_on = False  # the last burst was a resume that brought no byte of its range
        cut_resume = False
        for _ in range(64 * len(pieces)):
            start = self.resume_start(missing) if resume and not carry_on else missing & ~1
            last = index
            while chain and last + 1 < len(pieces) and self.chains(start, pieces[last], pieces[last + 1]):
                last += 1
            burst = self.run_burst(Burst(start, missing, pieces[last][1], resume), carry)
            outcome.bursts.append(burst)
            if burst.timed_out:
                outcome.timed_out = True
                break
            missing = max(missing, burst.end)
            while index < len(pieces) and missing > pieces[index][1]:
                index += 1
            if index == len(pieces):
                break
            if index > last:
                missing, resume, carry, carry_on = pieces[index][0], False, 0, False
                continue
            missing = max(missing, pieces[index][0])
            cut_resume |= resume
            carry_on = resume and not burst.brought
            carry = burst.count if carry_on else 0
            resume = True
        else:
            raise RuntimeError(f"read of {length} bytes at {offset:#x} resumed {64 * len(pieces)} times")
        runs = max(burst.longest_run for burst in outcome.bursts)
        if runs >= self.limits.timeout:
            outcome.reason = f"{runs} words in a row without a byte"
        elif cut_resume:
            outcome.reason = "a resume does not fit the CS# limit"
        outcome.promised = not outcome.reason
        return outcome

    def run(self, offset, length):
        """Run a read of ``length`` bytes at device ``offset`` once with every piece taken on by a burst that
        may carry it, and once with none, and decide whether it is promised. ``timed_out`` is None when the
        two runs end differently."""
        chained = self.run_once(offset, length, True)
        single = self.run_once(offset, length, False)
        chained.promised = chained.promised and single.promised
        chained.reason = chained.reason or single.reason
        if chained.timed_out != single.timed_out:
            chained.timed_out = None
        return chained
