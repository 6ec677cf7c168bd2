"""Integer model of the drift predictor, written from the fixed-point rules of the specification."""
import random

TEMP_W = 10
COEF_W = 18
PRED_W = 16
SEG_NUM = 64
RND_SHIFT = 11


def sat(value, width):
    high = (1 << (width - 1)) - 1
    low = -(1 << (width - 1))
    return max(low, min(high, value))


def rnd(value, shift):
    return (value + (1 << (shift - 1))) >> shift


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


class Tables:
    """Cell 1, cell 2 and the segment table as firmware writes them."""

    def __init__(self):
        self.rail = [0] * 128
        self.arail1 = [0] * 128
        self.arail2 = [0] * 256
        self.c0 = [0] * SEG_NUM
        self.c1 = [0] * SEG_NUM
        self.c2 = [0] * SEG_NUM
        self.lg = [0] * SEG_NUM

    def index(self, code):
        block = code >> 3
        rail = self.rail[block]
        return (self.arail1[block] + self.arail2[rail * 8 + (code & 7)]) % SEG_NUM

    def predict(self, code):
        seg = self.index(code)
        d = code & ((1 << self.lg[seg]) - 1)
        t = self.c2[seg] * d
        u = sat(self.c1[seg] + rnd(t, RND_SHIFT), COEF_W)
        v = u * d
        return sat(self.c0[seg] + rnd(v, RND_SHIFT), PRED_W)

    def words(self):
        """(word index, value) pairs for every table register, as written over APB."""
        out = []
        for i in range(128):
            out.append((0x80 + i, self.rail[i] | self.arail1[i] << 8))
        for j in range(256):
            out.append((0x100 + j, self.arail2[j]))
        mask = (1 << COEF_W) - 1
        for k in range(SEG_NUM):
            base = 0x200 + 4 * k
            out += [(base, self.c0[k] & mask), (base + 1, self.c1[k] & mask),
                    (base + 2, self.c2[k] & mask), (base + 3, self.lg[k])]
        return out


def random_tables(rng):
    """Every field random over its full range, so saturation and index wrap are reached."""
    tb = Tables()
    tb.rail = [rng.randrange(32) for _ in range(128)]
    tb.arail1 = [rng.randrange(64) for _ in range(128)]
    tb.arail2 = [rng.randrange(8) for _ in range(256)]
    span = 1 << (COEF_W - 1)
    for k in range(SEG_NUM):
        tb.c0[k] = rng.randrange(-span, span)
        tb.c1[k] = rng.randrange(-span, span)
        tb.c2[k] = rng.randrange(-span, span)
        tb.lg[k] = rng.randrange(16)
    return tb


def segmented_tables(rng, max_segments=SEG_NUM):
    """A recursive power-of-two segmentation with an EV cascade built for it."""
    segments = [(0, 1 << TEMP_W)]
    while len(segments) < max_segments:
        wide = [s for s in segments if s[1] > 1]
        if not wide or rng.random() < 0.05:
            break
        start, width = rng.choice(wide)
        segments.remove((start, width))
        segments += [(start, width // 2), (start + width // 2, width // 2)]
    segments.sort()
    tb = Tables()
    seg_of = [0] * (1 << TEMP_W)
    for k, (start, width) in enumerate(segments):
        for code in range(start, start + width):
            seg_of[code] = k
        tb.lg[k] = width.bit_length() - 1
        tb.c0[k] = rng.randrange(-4000, 4000)
        tb.c1[k] = rng.randrange(-20000, 20000)
        tb.c2[k] = rng.randrange(-20000, 20000)
    patterns = {}
    for block in range(128):
        first = seg_of[block * 8]
        offsets = tuple(seg_of[block * 8 + x] - first for x in range(8))
        rail = patterns.setdefault(offsets, len(patterns))
        tb.rail[block] = rail
        tb.arail1[block] = first
        for x in range(8):
            tb.arail2[rail * 8 + x] = offsets[x]
    assert len(patterns) <= 32
    return tb, segments


class Arbiter:
    """Request merging: a sensor code is taken in its own cycle, and the channels use the cycles without
    one and take turns among themselves."""

    def __init__(self, channels=2):
        self.channels = channels
        self.last_ch = 1

    def cycle(self, enabled, code, requests):
        """One cycle: code is the new sensor code or None, requests the channels requesting.
        Returns (sensor code taken or None, channel taken or None, ready bits)."""
        if not enabled:
            return None, None, 0
        if code is not None:
            return code, None, 0
        wanted = [ch for ch in range(self.channels) if requests[ch]]
        ready = 0
        for ch in range(self.channels):
            others = [c for c in wanted if c != ch]
            if not others or self.last_ch == others[0]:
                ready |= 1 << ch
        taken = next((ch for ch in wanted if ready >> ch & 1), None)
        if taken is not None:
            self.last_ch = taken
        return None, taken, ready
