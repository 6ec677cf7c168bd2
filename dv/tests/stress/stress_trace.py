import os

from model import tlm


def attach(bench):
    """With STRESS_TRACE=cs:low:high, log every port event and PHY burst that touches
    device offsets low to high of that CS. Does nothing when the variable is unset.
    """
    spec = os.environ.get("STRESS_TRACE")
    if not spec:
        return
    cs, low, high = (int(part, 0) for part in spec.split(":"))
    sb = bench.sb
    model = sb.model
    log = bench.log

    def touches(address, count):
        decoded = model.decode(address)
        if decoded != cs:
            return False
        offset = model.cfg[cs].offset(address)
        return offset <= high and offset + count > low

    def wrap(name, describe):
        original = getattr(sb, name)

        def hooked(cycle, *args):
            result = original(cycle, *args)
            text = describe(cycle, result, *args)
            if text:
                log.info("trace %d: %s", cycle, text)
            return result
        setattr(sb, name, hooked)

    def txn_touches(txn):
        span = (txn.length + 1) << txn.size
        start = txn.addr & ~(span - 1) if txn.burst == tlm.BURST_WRAP else txn.addr
        return txn.cs == cs and touches(start, span)

    def request(kind):
        def describe(cycle, txn, rid, address, length, size, burst):
            if txn_touches(txn):
                tag = f" seq {txn.seq}" if hasattr(txn, "seq") else ""
                return f"{kind} id {rid} addr {address:#x} len {length} size {size} burst {burst}{tag}"
        return describe

    wrap("sys_aw", request("AW"))
    wrap("sys_ar", request("AR"))
    wrap("xip_ar", request("XIP AR"))

    original_b = sb.sys_b

    def sys_b(cycle, bid, resp):
        queue = sb.sys_writes.get(bid)
        txn = queue[0] if queue else None
        original_b(cycle, bid, resp)
        if txn is not None and txn_touches(txn):
            log.info("trace %d: B id %d resp %d seq %d", cycle, bid, resp, txn.seq)
    sb.sys_b = sys_b

    original_xip_r = sb.xip_r

    def xip_r(cycle, rid, data, resp, last):
        txn = sb.xip_reads[0] if sb.xip_reads else None
        original_xip_r(cycle, rid, data, resp, last)
        if txn is not None and txn_touches(txn):
            shown = "X" if data is None else f"{data:#018x}"
            log.info("trace %d: XIP R id %d addr %#x beat %d resp %d last %d data %s", cycle, rid, txn.addr,
                     txn.beat - 1, resp, last, shown)
    sb.xip_r = xip_r

    original_burst = sb.phy_burst

    def phy_burst(channel, burst):
        original_burst(channel, burst)
        if burst.cs == cs and burst.address is not None:
            count = 2 * max(burst.data_periods, len(burst.periods) - 3)
            if burst.address <= high and burst.address + count > low:
                log.info("trace PHY cs %d %s cmd %#04x addr %#x periods %d low %d..%d", burst.cs, burst.kind,
                         burst.command, burst.address, len(burst.periods), burst.t_low, burst.t_high)
    sb.phy_burst = phy_burst
