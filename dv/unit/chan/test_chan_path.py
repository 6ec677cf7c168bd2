from collections import deque

import cocotb
from cocotb.triggers import FallingEdge, Timer

from chan_env import BaseEnv, check_entry_words
from chan_model import (CMD_REG_WR, CMD_WR, CPL_CUT, CPL_OK, CPL_TIMEOUT, DEST_CMP, DEST_RBUF,
                        DEST_XIP, OP_PAT, OP_RD, OP_REG, OP_SKIP, OP_WAKE, OP_WR, TMPL_PAT_RD,
                        TMPL_RD, TMPL_REG, TMPL_WR, TMPL_WRAP_RD, TMPL_WRAP_WR, byte_order,
                        default_templates, reservation, split_template, template, write_words)


class Entry:
    def __init__(self, cs, addr, count, write=False, wrap_lg=0, dest=DEST_RBUF, tag=0, data=None,
                 strobe=None):
        self.cs = cs
        self.addr = addr
        self.count = count
        self.write = write
        self.wrap_lg = wrap_lg
        self.dest = dest
        self.tag = tag
        self.order = byte_order(addr, count, wrap_lg)
        self.data = data
        self.strobe = strobe
        self.pushes = []
        self.cpls = []


class PathEnv(BaseEnv):
    """Presents ops on the scheduler side of the sequencer and models both buffers."""

    def __init__(self, dut, seed, **kw):
        super().__init__(dut, seed, **kw)
        self.ops = deque()
        self.wbuf = deque()
        self.cpls = []
        self.cmps = []
        self.mt_ends = 0

    async def start(self, templates=None):
        dut = self.dut
        self.start_clock()
        self.apply_cfg()
        for name in ("sc_op_valid", "wb_rd_valid", "phy_rx_valid", "tt_wr"):
            getattr(dut, name).value = 0
        dut.phy_rwds_in.value = 0
        dut.phy_dq_in.value = 0
        dut.rst_n.value = 0
        self.drive_op(None)
        await self.wait_cycles(3)
        tables = default_templates()
        tables.update(templates or {})
        for index, entry in tables.items():
            await FallingEdge(dut.clk)
            dut.tt_wr.value = 1
            dut.tt_wr_idx.value = index
            dut.tt_wr_data.value = entry
        await FallingEdge(dut.clk)
        dut.tt_wr.value = 0
        dut.rst_n.value = 1
        self.model = [bytearray(d.mem) for d in self.phy.devices]
        cocotb.start_soon(self.loop())

    def drive_op(self, op):
        dut = self.dut
        if op is None:
            dut.sc_op_valid.value = 0
            op = {}
        else:
            dut.sc_op_valid.value = 1
        dut.sc_op_kind.value = op.get("kind", 0)
        dut.sc_op_chain.value = op.get("chain", 0)
        dut.sc_op_cs.value = op.get("cs", 0)
        dut.sc_op_tmpl.value = op.get("tmpl", 0)
        dut.sc_op_addr.value = op.get("addr", 0)
        dut.sc_op_len.value = op.get("len", 0)
        dut.sc_op_dest.value = op.get("dest", 0)
        dut.sc_op_tag.value = op.get("tag", 0)
        dut.sc_op_first.value = op.get("first", 0)
        dut.sc_op_last.value = op.get("last", 0)
        dut.sc_op_rsv.value = op.get("rsv", 0)
        cs = op.get("cs", 0)
        dut.sc_op_strobe.value = self.cfg[cs].strobe
        dut.sc_op_deskew.value = self.cfg[cs].deskew

    async def loop(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            self.tick()
            self.phy_step()
            if int(dut.rst_n.value) == 0:
                dut.sc_op_valid.value = 0
                dut.wb_rd_valid.value = 0
                continue
            if int(dut.rp_push.value):
                self.pushes.append((int(dut.rp_push_data.value), int(dut.rp_push_err.value)))
            if int(dut.xw_valid.value):
                self.xw.append((int(dut.xw_line.value), int(dut.xw_word.value),
                                int(dut.xw_data.value), int(dut.xw_err.value)))
            if int(dut.rp_rel_valid.value):
                self.rels.append(int(dut.rp_rel_words.value))
            if int(dut.rp_cpl_valid.value):
                self.cpls.append((int(dut.rp_cpl_status.value), int(dut.rp_cpl_bytes.value),
                                  len(self.pushes), sum(self.rels)))
            if int(dut.rp_cmp_valid.value):
                self.cmps.append(int(dut.rp_cmp_fail.value))
            if int(dut.rp_timeout.value):
                self.timeouts += 1
            if int(dut.sq_mt_end.value):
                self.mt_ends += 1
            if self.wbuf:
                dut.wb_rd_valid.value = 1
                dut.wb_rd_data.value = self.wbuf[0][0]
                dut.wb_rd_strb.value = self.wbuf[0][1]
            else:
                dut.wb_rd_valid.value = 0
            self.drive_op(self.ops[0] if self.ops else None)
            await Timer(1, unit="ns")
            if self.ops and int(dut.sq_op_ready.value):
                self.ops.popleft()
            if self.wbuf and int(dut.wp_pop.value):
                self.wbuf.popleft()

    async def wait_idle(self, settle=4):
        quiet = 0
        while quiet < settle:
            await FallingEdge(self.dut.clk)
            if not self.ops and int(self.dut.sq_idle.value):
                quiet += 1
            else:
                quiet = 0

    async def wait_cpls(self, count):
        while len(self.cpls) < count:
            await FallingEdge(self.dut.clk)

    def op(self, entry, kind, start, count, first, last, chain=False):
        addrs = entry.order[start:start + count]
        device_wrap = entry.wrap_lg and self.cfg[entry.cs].wrap_lg == entry.wrap_lg
        if entry.write:
            tmpl = TMPL_WRAP_WR if device_wrap else TMPL_WR
        else:
            tmpl = TMPL_WRAP_RD if device_wrap else TMPL_RD
        rsv = reservation(addrs) if entry.dest == DEST_RBUF and not entry.write else 0
        return {"kind": kind, "chain": int(chain), "cs": entry.cs, "tmpl": tmpl, "addr": addrs[0],
                "len": count - 1, "dest": entry.dest, "tag": entry.tag, "first": int(first),
                "last": int(last), "rsv": rsv}

    async def read(self, entry, piece_max=None):
        """Issue one read entry as the scheduler would, resuming after cuts."""
        pos = 0
        first = True
        failed = False
        push_base = len(self.pushes)
        while pos < entry.count:
            count = entry.count - pos
            if piece_max:
                count = min(count, piece_max)
            kind = OP_SKIP if failed else OP_RD
            last = pos + count == entry.count
            op = self.op(entry, kind, pos, count, first, last)
            before = len(self.cpls)
            rel_before = sum(self.rels)
            pushes_before = len(self.pushes)
            self.ops.append(op)
            await self.wait_cpls(before + 1)
            status, got, pushed_total, _ = self.cpls[before]
            await self.wait_cycles(2)
            pushed = pushed_total - pushes_before
            released = sum(self.rels) - rel_before
            if entry.dest == DEST_RBUF:
                assert pushed + released == op["rsv"], \
                    f"piece at {op['addr']:#x}: pushed {pushed} + released {released} != {op['rsv']}"
            entry.cpls.append((status, got))
            if status == CPL_OK:
                assert got == count, f"OK completion with {got} of {count} bytes"
                pos += count
            elif status == CPL_CUT:
                assert got < count, "cut completion with every byte"
                pos += got
            else:
                failed = True
                pos += count
            first = False
        entry.pushes = self.pushes[push_base:]
        return entry

    def queue_write(self, entry, chain=False, split=None):
        order = entry.order
        if entry.data is None:
            entry.data = bytes(self.rng.getrandbits(8) for _ in order)
        for value, strb in write_words(order, entry.data, entry.strobe):
            self.wbuf.append((value, strb))
        mem = self.model[entry.cs]
        for i, a in enumerate(order):
            if entry.strobe is None or entry.strobe[i]:
                mem[a] = entry.data[i]
        if split is None:
            self.ops.append(self.op(entry, OP_WR, 0, entry.count, True, True, chain))
            return
        # two pieces of one entry, the second chained and starting inside the first one's last word
        self.ops.append(self.op(entry, OP_WR, 0, split, True, False, chain))
        self.ops.append(self.op(entry, OP_WR, split, entry.count - split, False, True, True))

    def check_memory(self):
        for cs in range(2):
            dev = self.phy.devices[cs].mem
            model = self.model[cs]
            bad = [a for a in range(len(model)) if dev[a] != model[a]]
            assert not bad, f"cs{cs}: {len(bad)} bytes differ, first at {bad[0]:#x}"


async def start_env(dut, seed, templates=None, rx_delay=7, **cfg):
    env = PathEnv(dut, seed, rx_delay=rx_delay)
    for c in env.cfg:
        for key, value in cfg.items():
            setattr(c, key, value)
    await env.start(templates)
    return env


async def read_and_check(env, entry, **kw):
    await env.read(entry, **kw)
    mem = env.model[entry.cs]
    check_entry_words(entry, entry.pushes, mem)
    return entry


async def mixed_traffic(env, count, max_len=200):
    rng = env.rng
    for _ in range(count):
        cs = rng.randrange(2)
        n = rng.randint(1, max_len)
        addr = rng.randrange(0, 0x8000)
        env.queue_write(Entry(cs, addr, n, write=True))
        await env.wait_idle()
        await read_and_check(env, Entry(cs, rng.randrange(0, 0x8000), rng.randint(1, max_len)))
        await read_and_check(env, Entry(cs, addr, n))
    env.check_memory()
    env.check_phy()


@cocotb.test()
async def linear_clk2_lat6(dut):
    env = await start_env(dut, 11, lat=6, ck_div=0)
    await mixed_traffic(env, 12)


@cocotb.test()
async def linear_clk4_lat16(dut):
    env = await start_env(dut, 12, lat=16, ck_div=1, rx_delay=11)
    await mixed_traffic(env, 8)


@cocotb.test()
async def variable_latency(dut):
    env = await start_env(dut, 13, lat=6, var_lat=1)
    for collide in (False, True, False, True):
        for dev in env.phy.devices:
            dev.collide_next = [collide] * 3
        await mixed_traffic(env, 1, max_len=64)
    counts = sorted({b["lat_count"] for d in env.phy.devices for b in d.bursts if "lat_count" in b})
    assert counts == [6, 12], f"device latency counts seen: {counts}"


@cocotb.test()
async def odd_edges(dut):
    env = await start_env(dut, 14)
    for addr, n in ((0x101, 1), (0x200, 1), (0x301, 2), (0x401, 3), (0x507, 10), (0x60F, 17)):
        env.queue_write(Entry(0, addr, n, write=True))
        await env.wait_idle()
        await read_and_check(env, Entry(0, addr - 1, n + 2))
        await read_and_check(env, Entry(0, addr, n))
    strobe = [i % 3 != 1 for i in range(24)]
    env.queue_write(Entry(1, 0x703, 24, write=True, strobe=strobe))
    await env.wait_idle()
    await read_and_check(env, Entry(1, 0x700, 32))
    env.check_memory()
    env.check_phy()


@cocotb.test()
async def chained_reads_writes(dut):
    env = await start_env(dut, 15)
    first = Entry(0, 0x1000, 64, write=True)
    second = Entry(0, 0x1040, 96, write=True)
    env.queue_write(first)
    env.queue_write(second, chain=True)
    await env.wait_idle()
    burst = env.phy.devices[0].bursts[-1]
    assert burst["data_periods"] == 80, f"chained write burst has {burst['data_periods']} periods"
    assert burst["periods"] == 3 + 12 + 80, "chained write has a gap or an extra period"

    one = Entry(0, 0x1000, 64)
    two = Entry(0, 0x1040, 96)
    base = len(env.pushes)
    ops_before = len(env.cpls)
    env.ops.append(env.op(one, OP_RD, 0, 64, True, True))
    env.ops.append(env.op(two, OP_RD, 0, 96, True, True, chain=True))
    await env.wait_cpls(ops_before + 2)
    await env.wait_cycles(2)
    assert [c[0] for c in env.cpls[-2:]] == [CPL_OK, CPL_OK]
    burst = env.phy.devices[0].bursts[-1]
    assert burst["periods"] == 3 + 12 + 80, f"chained read took {burst['periods']} periods"
    pushes = env.pushes[base:]
    check_entry_words(one, pushes[:8], env.model[0])
    check_entry_words(two, pushes[8:], env.model[0])
    env.check_memory()
    env.check_phy()


@cocotb.test()
async def device_wrap(dut):
    env = await start_env(dut, 16, wrap_lg=5)
    for addr in (0x2004, 0x2016, 0x201E):
        await read_and_check(env, Entry(0, addr, 32, wrap_lg=5))
        env.queue_write(Entry(0, addr, 32, wrap_lg=5, write=True))
        await env.wait_idle()
        await read_and_check(env, Entry(0, addr & ~31, 32))
    line = Entry(1, 0x3018, 64, wrap_lg=6, dest=DEST_XIP, tag=5)
    env.cfg[1].wrap_lg = 6
    env.apply_cfg()
    base = len(env.xw)
    await env.read(line)
    words = env.xw[base:]
    assert len(words) == 8, f"{len(words)} XIP words"
    for (tag, word, data, err), index in zip(words, range(8)):
        expect_word = ((0x3018 >> 3) + index) & 7
        assert tag == 5 and word == expect_word and not err
        expect = int.from_bytes(env.model[1][0x3000 + 8 * word:0x3000 + 8 * word + 8], "little")
        assert data == expect, f"XIP word {word}: {data:#x}, expected {expect:#x}"
    env.check_memory()
    env.check_phy()


@cocotb.test()
async def rwds_pauses(dut):
    env = await start_env(dut, 17)
    for pauses in ({3}, {0, 1, 2, 3}, {7, 8, 9}, {10, 20, 21, 40}, {120, 121, 122}):
        env.phy.devices[0].pause_beats = pauses
        entry = await read_and_check(env, Entry(0, 0x1235, 64))
        statuses = [c[0] for c in entry.cpls]
        assert statuses[-1] == CPL_OK
    env.phy.devices[0].pause_beats = set()
    env.check_phy()


@cocotb.test()
async def cut_and_resume(dut):
    # 101 cycles of CS# at clk/2 hold CA, 12 latency and 35 data periods, so the pauses force a cut
    env = await start_env(dut, 18, cs_max=101)
    env.phy.devices[0].pause_beats = set(range(10, 30))
    entry = await read_and_check(env, Entry(0, 0x4001, 67))
    statuses = [c[0] for c in entry.cpls]
    assert CPL_CUT in statuses and statuses[-1] == CPL_OK, f"statuses {statuses}"
    env.phy.devices[0].pause_beats = set()
    env.check_phy()


@cocotb.test()
async def never_toggles(dut):
    env = await start_env(dut, 19, timeout=20)
    env.phy.devices[0].never_toggle = True
    entry = await env.read(Entry(0, 0x5003, 100), piece_max=40)
    assert [c[0] for c in entry.cpls] == [CPL_TIMEOUT, CPL_TIMEOUT, CPL_TIMEOUT]
    check_entry_words(entry, entry.pushes, env.model[0], expect_err=True)
    assert all(err for _, err in entry.pushes)
    assert env.timeouts == 1
    # pieces that end on a word boundary hand no partial word to the next piece
    aligned = await env.read(Entry(0, 0x5100, 96), piece_max=40)
    assert [c[0] for c in aligned.cpls] == [CPL_TIMEOUT] * 3
    check_entry_words(aligned, aligned.pushes, env.model[0], expect_err=True)
    assert env.timeouts == 2
    env.phy.devices[0].never_toggle = False
    await read_and_check(env, Entry(0, 0x5003, 100))
    env.check_phy()


@cocotb.test()
async def never_toggles_cut(dut):
    # clk/4, latency 16 and a short CS# limit: every piece is cut before the timeout ends it
    env = await start_env(dut, 20, lat=16, ck_div=1, cs_max=200, timeout=30, rx_delay=13)
    env.phy.devices[1].never_toggle = True
    entry = Entry(1, 0x6000, 64)
    await env.read(entry)
    statuses = [c[0] for c in entry.cpls]
    assert statuses[-1] == CPL_TIMEOUT and CPL_CUT in statuses, f"statuses {statuses}"
    assert all(b == 0 for s, b in entry.cpls)
    check_entry_words(entry, entry.pushes, env.model[1], expect_err=True)
    env.check_phy()


@cocotb.test()
async def register_and_wake(dut):
    reg = template(CMD_REG_WR, reg=(0, 0x20 | 7 | (2 << 6)))
    env = await start_env(dut, 21, templates={TMPL_REG: reg})
    env.ops.append({"kind": OP_WAKE, "cs": 1})
    await env.wait_idle()
    assert env.phy.devices[1].wakes == [20], f"wake pulses {env.phy.devices[1].wakes}"
    env.ops.append({"kind": OP_REG, "cs": 0, "tmpl": TMPL_REG})
    await env.wait_idle()
    assert env.phy.devices[0].reg_writes == [(0, 0xA7)]
    assert env.mt_ends == 2
    env.cfg[0].lat = 7
    env.cfg[0].wrap_lg = 6
    env.apply_cfg()
    env.phy.devices[0].lat = 7
    env.queue_write(Entry(0, 0x700, 40, write=True))
    await env.wait_idle()
    await read_and_check(env, Entry(0, 0x6F0, 64))
    env.check_memory()
    env.check_phy()


@cocotb.test()
async def split_address_fields(dut):
    tables = {TMPL_RD: split_template(0xA0, 9, rd=True), TMPL_WR: split_template(CMD_WR, 13, wr=True)}
    env = await start_env(dut, 22, templates=tables)
    await mixed_traffic(env, 4)


@cocotb.test()
async def reset_mid_burst(dut):
    # the PHY keeps returning the words of the burst cut short, some after reset has ended
    env = await start_env(dut, 23, rx_delay=20)
    for entry, write in ((Entry(0, 0x100, 200), False), (Entry(1, 0x300, 120, write=True), True)):
        if write:
            env.queue_write(entry)
        else:
            env.ops.append(env.op(entry, OP_RD, 0, entry.count, True, True))
        await env.wait_cycles(60)
        dut.rst_n.value = 0
        env.phy.controller_reset()
        env.ops.clear()
        env.wbuf.clear()
        await env.wait_cycles(2)
        dut.rst_n.value = 1
        assert env.phy.in_flight, "no word in flight across the reset"
        env.model = [bytearray(d.mem) for d in env.phy.devices]
        env.pushes.clear()
        env.cpls.clear()
        env.rels.clear()
        await FallingEdge(dut.clk)
        await mixed_traffic(env, 2)


@cocotb.test()
async def pattern_compare(dut):
    env = await start_env(dut, 24)
    dev = env.phy.devices[0]
    for flip, expect in ((None, 0), ((5, 0x08), 0x08), ((17, 0x81), 0x81), ((15, 0x40), 0x40)):
        pattern = bytearray(env.pattern)
        if flip:
            pattern[flip[0] % 16] ^= flip[1]
        dev.pattern = bytes(pattern)
        before = len(env.cpls)
        env.ops.append({"kind": OP_PAT, "cs": 0, "tmpl": TMPL_PAT_RD, "addr": 0, "len": 31,
                        "dest": DEST_CMP, "first": 1, "last": 1})
        await env.wait_cpls(before + 1)
        await env.wait_cycles(2)
        assert env.cpls[before][0] == CPL_OK
        assert env.cmps[-1] == expect, f"fail vector {env.cmps[-1]:#x}, expected {expect:#x}"
    assert not env.pushes, "a pattern read reached the read buffer"
    env.check_phy()


@cocotb.test()
async def wrap_cut_and_resume(dut):
    # a device wrap read cut at the CS# limit resumes with another wrap command in wrap order
    env = await start_env(dut, 25, wrap_lg=6, cs_max=101)
    env.phy.devices[0].pause_beats = set(range(16, 36))
    entry = await read_and_check(env, Entry(0, 0x2037, 64, wrap_lg=6))
    statuses = [c[0] for c in entry.cpls]
    assert statuses[0] == CPL_CUT and statuses[-1] == CPL_OK, f"statuses {statuses}"
    env.phy.devices[0].pause_beats = set()
    env.check_phy()


@cocotb.test()
async def split_pieces(dut):
    # entries cut by the scheduler into pieces that end inside a word carry that word over
    env = await start_env(dut, 26)
    for addr, count, piece in ((0x1003, 100, 13), (0x2000, 64, 8), (0x3005, 77, 2), (0x4006, 9, 1),
                               (0x5001, 130, 64)):
        entry = await read_and_check(env, Entry(1, addr, count), piece_max=piece)
        assert all(c[0] == CPL_OK for c in entry.cpls)
    line = Entry(0, 0x6010, 64, dest=DEST_XIP, tag=2)
    base = len(env.xw)
    await env.read(line, piece_max=11)
    words = env.xw[base:]
    assert [w[1] for w in words] == [2, 3, 4, 5, 6, 7, 0, 1], f"XIP words {[w[1] for w in words]}"
    env.check_phy()


async def longest_delay_case(dut, ck_div, delay, seed):
    env = await start_env(dut, seed, lat=3, var_lat=1, ck_div=ck_div, rx_delay=delay)
    for collide in (False, True):
        for dev in env.phy.devices:
            dev.collide_all = collide
        await mixed_traffic(env, 2, max_len=48)
    counts = sorted({b["lat_count"] for d in env.phy.devices for b in d.bursts if "lat_count" in b})
    assert counts == [3, 6], f"device latency counts seen: {counts}"


@cocotb.test()
async def longest_receive_delay_half(dut):
    # variable latency 3 with the receive delay one cycle short of CA plus three periods
    await longest_delay_case(dut, 0, 11, 27)


@cocotb.test()
async def longest_receive_delay_quarter(dut):
    await longest_delay_case(dut, 1, 23, 28)


@cocotb.test()
async def never_toggles_chained_and_xip(dut):
    env = await start_env(dut, 29, timeout=12)
    env.phy.devices[0].never_toggle = True
    one = Entry(0, 0x1000, 48)
    two = Entry(0, 0x1030, 40)
    base = len(env.pushes)
    before = len(env.cpls)
    env.ops.append(env.op(one, OP_RD, 0, 48, True, True))
    env.ops.append(env.op(two, OP_RD, 0, 40, True, True, chain=True))
    await env.wait_cpls(before + 2)
    await env.wait_cycles(4)
    assert [c[0] for c in env.cpls[before:]] == [CPL_TIMEOUT, CPL_TIMEOUT]
    assert len(env.phy.devices[0].bursts) == 1, "the chained read ran as two bursts"
    pushes = env.pushes[base:]
    assert len(pushes) == 11 and all(err for _, err in pushes), f"{len(pushes)} words"

    line = Entry(0, 0x3018, 64, wrap_lg=6, dest=DEST_XIP, tag=1)
    env.cfg[0].wrap_lg = 6
    env.apply_cfg()
    mark = len(env.xw)
    await env.read(line)
    words = env.xw[mark:]
    assert [w[1] for w in words] == [3, 4, 5, 6, 7, 0, 1, 2], f"XIP words {[w[1] for w in words]}"
    assert all(w[0] == 1 and w[3] for w in words), "XIP words of a timed-out fill without error"
    assert env.timeouts == 2
    env.check_phy()


@cocotb.test()
async def chained_pieces_mid_word(dut):
    env = await start_env(dut, 30)
    for addr, count, split in ((0x1103, 100, 41), (0x1201, 64, 3), (0x1306, 30, 10)):
        env.queue_write(Entry(0, addr, count, write=True), split=split)
        await env.wait_idle()
        assert env.phy.devices[0].bursts[-1]["data_periods"] == ((addr & 1) + count + 1) // 2
        entry = Entry(0, addr, count)
        base = len(env.pushes)
        before = len(env.cpls)
        env.ops.append(env.op(entry, OP_RD, 0, split, True, False))
        env.ops.append(env.op(entry, OP_RD, split, count - split, False, True, chain=True))
        await env.wait_cpls(before + 2)
        await env.wait_cycles(2)
        check_entry_words(entry, env.pushes[base:], env.model[0])
    env.check_memory()
    env.check_phy()
