"""Expected device contents and write sequences, kept from the AXI side."""

from cocotbext.axi import AxiBurstType

from model import psram_phy as pm


def burst_addresses(address, length, burst=AxiBurstType.INCR, size=3):
    """Byte addresses of a transfer in the order AXI moves them.

    INCR runs upward from ``address``. WRAP walks the container of ``length``
    bytes (beats times ``1 << size``) that holds ``address``, from ``address``.
    """
    if burst == AxiBurstType.WRAP:
        base = address - address % length
        return [base + (address - base + k) % length for k in range(length)]
    return [address + k for k in range(length)]


def incr_range(address, length, size=3):
    """First and last byte of an INCR burst that moves ``length`` bytes from ``address`` in beats of ``1 << size``.

    The range runs to the end of the last beat, also where its strobes are low,
    because the burst occupies whole beats: cocotbext-axi sends
    ``ceil((length + address % beat) / beat)`` beats.
    """
    beat = 1 << size
    beats = (length + address % beat + beat - 1) // beat
    return address, address - address % beat + beats * beat - 1


def device_words(first, last):
    """Device words (two bytes each) that hold the bytes ``first`` to ``last``."""
    return last // 2 - first // 2 + 1


class Mirror:
    """Expected bytes of every device and the byte writes each device must see, in order.

    Addresses are system addresses. The harness's committed configuration
    (``env.cs_cfg``) maps them to a CS and a device offset.
    """

    def __init__(self, env):
        self.env = env
        self.mem = {}
        self.epoch = {cs: 0 for cs in range(4)}
        self.log = {cs: [] for cs in range(4)}

    def locate(self, address):
        cs = self.env.cs_for(address)
        if cs is None:
            raise ValueError(f"address {address:#x} is in no configured region")
        return cs, self.env.cs_cfg[cs].offset(address)

    def write(self, address, data, burst=AxiBurstType.INCR, size=3):
        """Record a write of ``data`` (every strobe high)."""
        for target, value in zip(burst_addresses(address, len(data), burst, size), data):
            cs, offset = self.locate(target)
            self.mem[(cs, offset)] = value
            self.log[cs].append((offset, value))

    def byte(self, address):
        cs, offset = self.locate(address)
        value = self.mem.get((cs, offset))
        return pm.fill_byte(cs, offset, self.epoch[cs]) if value is None else value

    def expect(self, address, length, burst=AxiBurstType.INCR, size=3):
        return bytes(self.byte(a) for a in burst_addresses(address, length, burst, size))

    def lose(self, cs):
        """The device went through deep power-down: its contents are gone."""
        self.epoch[cs] += 1
        for key in [key for key in self.mem if key[0] == cs]:
            del self.mem[key]

    def check_logs(self, ordered=True):
        """Compare every device's write log with the writes recorded here.

        With ``ordered`` false only the order of the writes to each byte address
        counts, for tests whose non-overlapping writes may reach the device in any
        order. Every byte must still be written exactly as often as recorded.
        """
        for cs, expected in self.log.items():
            if ordered:
                self.env.phy[cs >> 1].check_write_log(cs, expected)
                continue
            seen = _per_address(self.env.device(cs).write_log)
            want = _per_address(expected)
            for offset in sorted(set(seen) | set(want)):
                if seen.get(offset, []) != want.get(offset, []):
                    raise pm.ModelError(
                        f"CS{cs} byte {offset:#x}: device saw writes {[hex(v) for v in seen.get(offset, [])]}, "
                        f"expected {[hex(v) for v in want.get(offset, [])]}")


def _per_address(log):
    writes = {}
    for offset, value in log:
        writes.setdefault(offset, []).append(value)
    return writes
