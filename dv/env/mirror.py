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

    def check_logs(self):
        """Compare every device's write log with the writes recorded here."""
        for cs, expected in self.log.items():
            self.env.phy[cs >> 1].check_write_log(cs, expected)
