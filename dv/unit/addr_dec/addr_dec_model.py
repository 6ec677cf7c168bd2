"""Reference model of the address decoder: CS regions, device offsets and enqueue arbitration."""

NUM_CS = 4
NUM_CH = 2
SRC_SYS, SRC_XIP_FILL, SRC_XIP_PF = 0, 1, 2
RD, WR, XIP = 0, 1, 2
DEV_ADDR_MASK = (1 << 28) - 1


class CsConfig:
    def __init__(self, base, size_lg, en, valid):
        self.base = base  # address bits [31:12]
        self.size_lg = size_lg  # size is 4 KB << size_lg
        self.en = en
        self.valid = valid

    def contains(self, addr):
        return (addr >> 12) >> self.size_lg == self.base >> self.size_lg


def lookup(cfgs, addr):
    """(hit, ok, cs) for an address; the lowest CS wins where regions overlap."""
    for cs, cfg in enumerate(cfgs):
        if cfg.contains(addr):
            return True, bool(cfg.en and cfg.valid), cs
    return False, False, 0


def device_offset(cfgs, cs, addr):
    return addr & ((4096 << cfgs[cs].size_lg) - 1) & DEV_ADDR_MASK


class Arbiter:
    """Per-channel round robin over system reads, write chunks and XIP fills; prefetches last."""

    def __init__(self):
        self.ptr = [RD] * NUM_CH

    def cycle(self, cfgs, rd, wr, xip, hold, close, ready):
        """rd, wr and xip are request dicts or None. Returns the expected outputs of one cycle."""
        out = {"rd_ready": False, "wr_ready": False, "xip_ready": False, "drop": False,
               "refused": False, "enq": [None] * NUM_CH}
        usable = [bool(c.en and c.valid) for c in cfgs]

        def held(req):
            return bool(hold >> (req["cs"] >> 1) & 1)

        if xip is not None and xip["prefetch"]:
            hit, ok, cs = lookup(cfgs, xip["addr"])
            if close or not (hit and ok and cs == xip["cs"]):
                out["drop"] = True
                out["xip_ready"] = True
        # reads and fills are checked again at enqueue: an unusable CS refuses them once
        # its channel is not held
        if xip is not None and not xip["prefetch"] and not usable[xip["cs"]] and not held(xip):
            out["drop"] = True
            out["xip_ready"] = True
        if rd is not None and not usable[rd["cs"]] and not held(rd):
            out["refused"] = True
        for ch in range(NUM_CH):
            if hold >> ch & 1:
                continue
            req = [rd is not None and usable[rd["cs"]] and rd["cs"] >> 1 == ch,
                   wr is not None and wr["cs"] >> 1 == ch,
                   xip is not None and not out["drop"] and usable[xip["cs"]] and xip["cs"] >> 1 == ch]
            if req[XIP] and xip["prefetch"] and (req[RD] or req[WR]):
                req[XIP] = False
            grant = None
            for k in range(3):
                src = (self.ptr[ch] + k) % 3
                if req[src]:
                    grant = src
                    break
            if grant is None:
                continue
            request = (rd, wr, xip)[grant]
            entry = {
                "write": grant == WR,
                "src": SRC_SYS if grant != XIP else (SRC_XIP_PF if xip["prefetch"] else SRC_XIP_FILL),
                "tag": request["line"] if grant == XIP else request["id"],
                "cs": request["cs"] & 1,
                "addr": device_offset(cfgs, request["cs"], request["addr"]),
                "len": 63 if grant == XIP else request["len"],
                "wrap_lg": 6 if grant == XIP else request["wrap_lg"],
                "source": grant,
            }
            out["enq"][ch] = entry
            if ready >> ch & 1:
                out[("rd_ready", "wr_ready", "xip_ready")[grant]] = True
                self.ptr[ch] = (grant + 1) % 3
        out["inv"] = out["wr_ready"]
        return out
