from bisect import bisect_right

NUM_CS = 4
DQ = 8
STROBE_RESET = 0
DESKEW_RESET = 16

# PER-CS OFFSETS
CS_BLOCK = 0x100
CS_STRIDE = 0x40
STROBE = 0x14
DESKEW_LO = 0x18
DESKEW_HI = 0x1C
VALID_BIT = 31


def lane_mask(strb):
    return sum(0xFF << (8 * lane) for lane in range(4) if strb >> lane & 1)


def deskew_bus(deskew):
    """The PHY's 40-bit deskew_code of eight codes."""
    return sum((code & 0x1F) << (5 * bit) for bit, code in enumerate(deskew))


class Codes:
    """Strobe, eight deskew codes and VALID of one CS."""

    __slots__ = ("strobe", "deskew", "valid")

    def __init__(self, strobe=STROBE_RESET, deskew=None, valid=0):
        self.strobe = strobe
        self.deskew = tuple(deskew) if deskew is not None else (DESKEW_RESET,) * DQ
        self.valid = valid

    def key(self):
        return self.strobe, deskew_bus(self.deskew)

    def words(self):
        """(STROBE, DESKEW_LO, DESKEW_HI) as the registers read them."""
        low = sum(code << (5 * bit) for bit, code in enumerate(self.deskew[:6]))
        high = self.deskew[6] | self.deskew[7] << 5
        return self.valid << VALID_BIT | self.strobe, low, high

    def written(self, offset, data, strb):
        """The codes after a write of ``data`` with byte strobes ``strb`` to the register at ``offset``."""
        strobe_word, low, high = self.words()
        lanes = lane_mask(strb)
        if offset == STROBE:
            strobe_word = (strobe_word & ~lanes | data & lanes) & (1 << VALID_BIT | 0xFF)
        elif offset == DESKEW_LO:
            low = (low & ~lanes | data & lanes) & 0x3FFF_FFFF
        elif offset == DESKEW_HI:
            high = (high & ~lanes | data & lanes) & 0x3FF
        else:
            raise ValueError(f"offset {offset:#x} holds no live code")
        deskew = [(low >> (5 * bit)) & 0x1F for bit in range(6)] + [high & 0x1F, high >> 5 & 0x1F]
        return Codes(strobe_word & 0xFF, deskew, strobe_word >> VALID_BIT & 1)

    def __eq__(self, other):
        return isinstance(other, Codes) and (self.strobe, self.deskew, self.valid) == \
            (other.strobe, other.deskew, other.valid)

    def __repr__(self):
        return f"strobe {self.strobe} deskew {list(self.deskew)}"


class LiveCodes:
    """Live codes of every CS over time, as (edge, codes, source) entries in edge order.

    A write to STROBE, DESKEW_LO or DESKEW_HI loads all nine codes and VALID of its CS at the
    rising edge that completes its access, and the codes taken at edge ``e`` are held from cycle
    ``e`` on (cycle ``n`` is launched by rising edge ``n``). A burst carries the codes its CS has
    in the cycle before CS# falls.
    """

    def __init__(self):
        self.reset(0)

    def reset(self, edge):
        self.entries = {cs: [(edge, Codes(), "reset")] for cs in range(NUM_CS)}
        self.edges = {cs: [edge] for cs in range(NUM_CS)}

    @staticmethod
    def decode(address):
        """(cs, offset) of a live-code register address, or None."""
        address &= 0x3FFC
        if not CS_BLOCK <= address < CS_BLOCK + NUM_CS * CS_STRIDE:
            return None
        cs, offset = divmod(address - CS_BLOCK, CS_STRIDE)
        return (cs, offset) if offset in (STROBE, DESKEW_LO, DESKEW_HI) else None

    def write(self, cs, offset, data, strb, edge, source="write"):
        """A firmware write taken at ``edge``."""
        codes = self.at(cs, edge).written(offset, data, strb)
        self._add(cs, edge, codes, source)
        return codes

    def load(self, cs, codes, edge, source="load"):
        """Codes the hardware loads at ``edge``, for example from a stored set."""
        self._add(cs, edge, codes, source)

    def _add(self, cs, edge, codes, source):
        entries = self.entries[cs]
        if edge < entries[-1][0]:
            raise ValueError(f"CS{cs}: code change at edge {edge} after one at edge {entries[-1][0]}")
        entries.append((edge, codes, source))
        self.edges[cs].append(edge)

    def entry(self, cs, edge):
        """(edge, codes, source) of the last change taken at or before ``edge``."""
        index = bisect_right(self.edges[cs], edge) - 1
        return self.entries[cs][max(index, 0)]

    def at(self, cs, edge):
        return self.entry(cs, edge)[1]

    def burst_entry(self, cs, fall):
        """The change whose codes a burst with CS# falling in cycle ``fall`` carries."""
        return self.entry(cs, fall - 1)
