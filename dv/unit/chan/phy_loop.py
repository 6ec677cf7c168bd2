# Device command byte bits
CMD_READ = 0x80
CMD_REG = 0x40
CMD_LINEAR = 0x20
CMD_PATTERN = 0x10

CA_BEATS = 6
WRAP_SIZES = (16, 32, 64, 128)


class Device:
    """One PSRAM device with the project's own CA layout."""

    def __init__(self, name, rng, size=1 << 16):
        self.name = name
        self.rng = rng
        self.mem = bytearray(rng.getrandbits(8) for _ in range(size))
        self.size = size
        self.lat = 6
        self.fixed = True
        self.wrap_code = 1
        self.pattern = bytes(range(0x10, 0x20))
        self.reg_writes = []
        self.wakes = []
        self.collide_next = []  # refresh collisions of the coming bursts, consumed in order
        self.collide_all = False
        self.pause_beats = set()  # data beat indexes of the coming read bursts that hold RWDS
        self.never_toggle = False
        self.bursts = []
        self.errors = []
        self.burst = None

    # BURSTS
    def begin(self, cycle):
        collide = self.collide_all or (self.collide_next.pop(0) if self.collide_next else False)
        self.burst = {
            "start": cycle, "beats": [], "phase": "ca", "collide": collide, "lat_left": 0,
            "periods": 0, "stream": 0, "beat": 0, "level": 0, "reg": None, "cmd": None,
            "waddr": 0, "data_periods": 0, "first_data_period": None, "waits": [],
        }

    def end(self, cycle):
        burst = self.burst
        self.burst = None
        if burst is None:
            return
        burst["low_cycles"] = cycle - burst["start"]
        if burst["periods"] == 0:
            self.wakes.append(burst["low_cycles"])
            return
        if burst["reg"] is not None:
            reg, value = burst["reg"]
            self.reg_writes.append((reg, value))
            if reg == 0:
                self.lat = value & 0x1F
                self.fixed = bool(value & 0x20)
                self.wrap_code = (value >> 6) & 3
        self.bursts.append(burst)

    def byte_addr(self, burst, k):
        start = burst["waddr"] * 2
        if burst["cmd"] & CMD_LINEAR or burst["cmd"] & CMD_REG:
            return (start + k) % self.size
        size = WRAP_SIZES[self.wrap_code]
        base = start & ~(size - 1)
        return base + ((start - base + k) % size)

    def period(self, dq_out, dq_oe, rwds_out, rwds_oe, cycle):
        """One CK period; returns (rwds, dq) of the word the PHY sends back."""
        burst = self.burst
        burst["periods"] += 1
        beats = (dq_out & 0xFF, dq_out >> 8)
        if burst["phase"] == "ca":
            if not dq_oe:
                self.errors.append(f"{self.name}: CA period without dq_oe at {cycle}")
            burst["beats"].extend(beats)
            rwds = 3 if burst["collide"] else 0
            if len(burst["beats"]) >= CA_BEATS:
                self.decode(burst)
            return rwds, 0
        if burst["phase"] == "lat":
            if dq_oe or rwds_oe:
                self.errors.append(f"{self.name}: drive during latency at {cycle}")
            burst["lat_left"] -= 1
            if burst["lat_left"] == 0:
                burst["phase"] = "data"
            return 0, 0
        if burst["phase"] == "reg":
            burst["reg"] = (burst["waddr"], (beats[0] << 8) | beats[1])
            burst["phase"] = "over"
            return 0, 0
        if burst["phase"] == "over":
            self.errors.append(f"{self.name}: period after a register write at {cycle}")
            return 0, 0
        if burst["first_data_period"] is None:
            burst["first_data_period"] = burst["periods"] - 1
        burst["data_periods"] += 1
        if burst["cmd"] & CMD_READ:
            return self.read_period(burst)
        if not (dq_oe and rwds_oe):
            self.errors.append(f"{self.name}: write data period without output enables at {cycle}")
        for b in range(2):
            if not (rwds_out >> b) & 1:
                self.mem[self.byte_addr(burst, burst["stream"])] = beats[b]
            burst["stream"] += 1
        return 0, 0

    def read_period(self, burst):
        rwds = 0
        dq = 0
        for b in range(2):
            hold = self.never_toggle or (burst["beat"] in self.pause_beats)
            burst["beat"] += 1
            if not hold:
                burst["level"] ^= 1
                if burst["cmd"] & CMD_PATTERN:
                    value = self.pattern[burst["stream"] % 16]
                else:
                    value = self.mem[self.byte_addr(burst, burst["stream"])]
                burst["stream"] += 1
                dq |= value << (8 * b)
            rwds |= burst["level"] << b
        return rwds, dq

    def decode(self, burst):
        beats = burst["beats"]
        burst["cmd"] = beats[0]
        burst["waddr"] = (beats[1] << 24) | (beats[2] << 16) | (beats[3] << 8) | beats[4]
        if beats[5] != 0:
            self.errors.append(f"{self.name}: CA beat 5 not zero")
        if burst["cmd"] & CMD_REG:
            burst["phase"] = "reg"
            return
        count = self.lat * 2 if (self.fixed or burst["collide"]) else self.lat
        burst["lat_count"] = count
        burst["lat_left"] = count
        burst["phase"] = "lat" if count else "data"


class PhyLoop:
    """Two devices behind one PHY with a fixed receive delay and interface checks.

    The testbench calls step() once per clock, at the falling edge, with the PHY outputs of
    that cycle, and drives the returned word it gives back.
    """

    def __init__(self, rng, rx_delay=7, cs_max=(4000, 4000), hmin=(0, 0)):
        self.rng = rng
        self.devices = [Device("cs0", rng), Device("cs1", rng)]
        self.rx_delay = rx_delay
        self.cs_max = list(cs_max)
        self.hmin = list(hmin)
        self.cycle = 0
        self.returns = {}
        self.prev_cs_n = 3
        self.low_start = None
        self.high_start = -1000  # CS# counts as high long before the first burst
        self.active = None
        self.last_ck = None
        self.last_codes = None
        self.skip_codes = 0
        self.in_flight = 0
        self.errors = []
        self.periods = 0
        self.returned = 0

    def step(self, ck_en, ck_div, cs_n, dq_out, dq_oe, rwds_out, rwds_oe, codes):
        """Advance one cycle; returns (rx_valid, rwds_in, dq_in) for this cycle."""
        cycle = self.cycle
        self.cycle += 1

        # codes and ratio move only with both CS# high and nothing in flight
        state = (codes, ck_div)
        if self.skip_codes:
            self.skip_codes -= 1
        elif self.last_codes is not None and state != self.last_codes:
            if cs_n != 3 or self.in_flight:
                self.errors.append(f"codes changed at {cycle} with cs_n={cs_n} in flight {self.in_flight}")
        self.last_codes = state

        if cs_n == 0:
            self.errors.append(f"both CS# low at {cycle}")
        if cs_n != self.prev_cs_n:
            if self.prev_cs_n == 3:
                sel = 0 if cs_n == 2 else 1
                # the high time follows the CS that ended the last burst
                high = cycle - self.high_start
                least = max(self.hmin[self.active], 1) if self.active is not None else 0
                if high < least:
                    self.errors.append(f"CS# high {high} cycles before {cycle}, minimum {least}")
                self.low_start = cycle
                self.active = sel
                self.devices[sel].begin(cycle)
            elif cs_n == 3:
                dev = self.devices[self.active]
                low = cycle - self.low_start
                periods = dev.burst["periods"] if dev.burst else 0
                if periods and low > self.cs_max[self.active]:
                    self.errors.append(f"CS# low {low} cycles, limit {self.cs_max[self.active]}")
                dev.end(cycle)
                self.high_start = cycle
            else:
                self.errors.append(f"CS# switched without a high cycle at {cycle}")
        self.prev_cs_n = cs_n

        if rwds_oe and not dq_oe:
            self.errors.append(f"rwds_oe without dq_oe at {cycle}")
        if ck_en:
            self.periods += 1
            if cs_n == 3:
                self.errors.append(f"CK with both CS# high at {cycle}")
            else:
                dev = self.devices[self.active]
                if dev.burst["periods"] == 0 and cycle != self.low_start + 1:
                    self.errors.append(f"first CK not one cycle after CS# fell at {cycle}")
                spacing = 4 if ck_div else 2
                if self.last_ck is not None and cycle - self.last_ck < spacing:
                    self.errors.append(f"CK periods {cycle - self.last_ck} cycles apart at {cycle}")
                # cycles with CS# low and CK stopped between two periods of one burst
                if dev.burst["periods"] and self.last_ck is not None and cycle - self.last_ck > spacing:
                    dev.burst["waits"].append((dev.burst["periods"], cycle - self.last_ck - spacing))
                rwds, dq = dev.period(dq_out, dq_oe, rwds_out, rwds_oe, cycle)
                self.returns[cycle + self.rx_delay] = (rwds, dq)
                self.in_flight += 1
            self.last_ck = cycle

        word = self.returns.pop(cycle, None)
        if word is None:
            return 0, 0, 0
        self.in_flight -= 1
        self.returned += 1
        return 1, word[0], word[1]

    def controller_reset(self):
        # reset moves the codes and may cut a burst short while its words are still in flight
        self.skip_codes = 2
        self.last_ck = None

    def all_errors(self):
        errs = list(self.errors)
        for dev in self.devices:
            errs.extend(dev.errors)
        return errs
