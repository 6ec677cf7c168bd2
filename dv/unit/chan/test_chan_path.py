import random
from collections import deque

import cocotb
from cocotb.triggers import FallingEdge, Timer

from chan_env import BaseEnv, check_entry_words, pack
from chan_model import (CMD_REG_WR, CMD_WR, CPL_CUT, CPL_OK, CPL_TIMEOUT, DEST_CMP, DEST_RBUF,
                        DEST_XIP, OP_PAT, OP_RD, OP_REG, OP_SKIP, OP_WAKE, OP_WR, TMPL_PAT_RD,
                        TMPL_RD, TMPL_REG, TMPL_WR, TMPL_WRAP_RD, TMPL_WRAP_WR, byte_order,
                        bytes_at_cut, cut_periods, default_templates, expected_read_words,
                        lead_fit_periods, reservation, resume_start,
                        split_template, template,
                        timeout_counts, timeout_peak, word_kinds, words_closed, write_words)
from model.tlm import lead_bytes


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
        self.pieces = []


class PathEnv(BaseEnv):
    """Presents ops on the scheduler side of the sequencer and models both buffers."""

    # The longest case ends near 9,700 cycles, so a hung path fails at 25,000
    def __init__(self, dut, seed, watchdog=25000, **kw):
        super().__init__(dut, seed, watchdog=watchdog, **kw)
        self.ops = deque()
        self.wbuf = deque()
        self.cpls = []
        self.cmps = []
        self.passes = []
        self.mt_ends = 0
        self.page_lg = 10

    def apply_cfg(self):
        super().apply_cfg()
        self.dut.cfg_page_lg.value = pack([self.page_lg] * 2, 4)
        self.dut.dt_strobe.value = pack([c.strobe for c in self.cfg], 8)
        self.dut.dt_deskew.value = pack([c.deskew for c in self.cfg], 40)

    async def start(self, templates=None):
        dut = self.dut
        self.start_clock()
        self.apply_cfg()
        for name in ("sc_op_valid", "wb_rd_valid", "phy_rx_valid", "tt_wr", "tr_cmp_shift"):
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
                self.passes.append(int(dut.rp_cmp_pass.value))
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

    async def read(self, entry, piece_max=None, pieces=None, max_pieces=64, between=None):
        """Issue one read entry as the scheduler would, resuming after cuts.

        ``between`` is awaited after every cut, before the resume is issued, as a maintenance op
        may take the channel there.
        """
        state = {"pos": 0, "first": True, "failed": False}
        entry.pushes = []
        sizes = list(pieces or [])
        while state["pos"] < entry.count:
            count = entry.count - state["pos"]
            if sizes:
                count = min(count, sizes.pop(0))
            elif piece_max:
                count = min(count, piece_max)
            count = min(count, self.linear_run(entry, state["pos"]))
            assert len(entry.cpls) < max_pieces, f"entry at {entry.addr:#x} resumed without end"
            before = len(self.cpls)
            self.ops.append(self.piece(entry, state, count))
            await self.wait_cpls(before + 1)
            await self.wait_cycles(2)
            self.settle(entry, state, before)
            if between and entry.cpls[-1][0] == CPL_CUT:
                await between()
        return entry

    async def pattern_read(self, cs, count=16):
        """One pattern read of the comparator, as a probe, training or verify read runs it."""
        before = len(self.cpls)
        self.ops.append({"kind": OP_PAT, "cs": cs, "tmpl": TMPL_PAT_RD, "addr": 0, "len": count - 1,
                         "dest": DEST_CMP, "first": 1, "last": 1})
        await self.wait_cpls(before + 1)
        await self.wait_cycles(2)
        assert self.cpls[before][0] == CPL_OK, f"pattern read completed with {self.cpls[before]}"

    def linear_run(self, entry, pos):
        """Bytes from pos up to the container end of a wrap that runs as linear pieces."""
        order = entry.order
        if not entry.wrap_lg or self.cfg[entry.cs].wrap_lg == entry.wrap_lg:
            return entry.count - pos
        run = 1
        while pos + run < entry.count and order[pos + run] == order[pos + run - 1] + 1:
            run += 1
        return run

    def piece(self, entry, state, count, chain=False):
        kind = OP_SKIP if state["failed"] else OP_RD
        last = state["pos"] + count == entry.count
        op = self.op(entry, kind, state["pos"], count, state["first"], last, chain)
        state["op"] = op
        state["count"] = count
        return op

    def settle(self, entry, state, index):
        """Take completion number index for the piece last issued for entry."""
        op = state["op"]
        count = state["count"]
        status, got, pushed_total, rel_total = self.cpls[index]
        prev_push, prev_rel = (self.cpls[index - 1][2:4]) if index else (0, 0)
        pushed = pushed_total - prev_push
        released = rel_total - prev_rel
        if entry.dest == DEST_RBUF:
            assert pushed + released == op["rsv"], \
                f"piece at {op['addr']:#x}: pushed {pushed} + released {released} != {op['rsv']}"
            covered = got if status == CPL_CUT else count
            closed = words_closed(entry.order, state["pos"], state["pos"] + covered)
            assert pushed == closed, f"piece at {op['addr']:#x}: pushed {pushed}, expected {closed}"
        entry.cpls.append((status, got))
        entry.pushes.extend(self.pushes[pushed_total - pushed:pushed_total])
        entry.pieces.append({"rsv": op["rsv"], "pushed": pushed, "released": released,
                             "addr": op["addr"], "first": op["first"]})
        if status == CPL_OK:
            assert got == count, f"OK completion with {got} of {count} bytes"
            state["pos"] += count
        elif status == CPL_CUT:
            assert got < count, "cut completion with every byte"
            state["pos"] += got
        else:
            state["failed"] = True
            state["pos"] += count
        state["first"] = False

    async def read_chained(self, entries, between=None, max_pieces=64):
        """Issue the first pieces of several entries as one chained burst, then resume each
        entry on its own in queue order, as the scheduler does after a cut or a timeout."""
        push_base = len(self.pushes)
        states = [{"pos": 0, "first": True, "failed": False} for _ in entries]
        before = len(self.cpls)
        for i, (entry, state) in enumerate(zip(entries, states)):
            self.ops.append(self.piece(entry, state, entry.count, chain=i > 0))
        await self.wait_cpls(before + len(entries))
        await self.wait_cycles(2)
        for i, (entry, state) in enumerate(zip(entries, states)):
            entry.pushes = []
            self.settle(entry, state, before + i)
        if between:
            between()
        for entry, state in zip(entries, states):
            while state["pos"] < entry.count:
                assert len(entry.cpls) < max_pieces, f"entry at {entry.addr:#x} resumed without end"
                index = len(self.cpls)
                self.ops.append(self.piece(entry, state, entry.count - state["pos"]))
                await self.wait_cpls(index + 1)
                await self.wait_cycles(2)
                self.settle(entry, state, index)
        return self.pushes[push_base:]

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
    # the first piece times out and the skips follow, each keeping the word it ends inside
    check_pieces(entry, [6, 6, 3], [5, 5, 3], [1, 1, 0])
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


def match_counts(stream, pattern, count, skip=()):
    """Per DQ, the compared bytes whose bit matches the pattern, held at 15."""
    return [min(15, sum(1 for k in range(count) if k not in skip
                        and not ((stream[k] ^ pattern[k]) >> bit) & 1)) for bit in range(8)]


@cocotb.test()
async def pattern_pass_counts(dut):
    # 8-byte reads with random bad bits, a 16-byte read that matches throughout and so holds its
    # counts at 15, and a shifted compare whose edge byte is not counted
    env = await start_env(dut, 26)
    dev = env.phy.devices[0]
    rng = random.Random(26)
    cases = [(8, 0, {k: rng.randrange(256) for k in range(8) if rng.random() < 0.7})
             for _ in range(6)]
    cases += [(8, 0, {}), (8, 0, {k: 0xFF for k in range(8)}), (16, 0, {}), (16, 1, {3: 0x21})]
    for count, shift, flips in cases:
        move = 1 if shift == 1 else 0
        stream = bytearray(env.pattern[(i + move) % 16] for i in range(16))
        for k, bits in flips.items():
            stream[k] ^= bits
        dev.pattern = bytes(stream)
        dut.tr_cmp_shift.value = shift
        before = len(env.cpls)
        env.ops.append({"kind": OP_PAT, "cs": 0, "tmpl": TMPL_PAT_RD, "addr": 0, "len": count - 1,
                        "dest": DEST_CMP, "first": 1, "last": 1})
        await env.wait_cpls(before + 1)
        await env.wait_cycles(2)
        assert env.cpls[before][0] == CPL_OK
        expected = [env.pattern[(k + move) % 16] for k in range(16)]
        skip = (count - 1,) if shift == 1 else ()
        want = match_counts(stream, expected, count, skip)
        got = [(env.passes[-1] >> (4 * bit)) & 0xF for bit in range(8)]
        assert got == want, f"{count} bytes, shift {shift}, flips {flips}: counts {got}, expected {want}"
    dut.tr_cmp_shift.value = 0
    env.check_phy()


@cocotb.test()
async def pattern_compare_shift(dut):
    # The device stream is the pattern moved by one beat. A shifted compare skips the byte whose
    # neighbour lies outside the op, so a bad byte there goes unseen and any other is caught.
    env = await start_env(dut, 25)
    dev = env.phy.devices[0]
    cases = (
        (1, +1, None, 0), (1, +1, (15, 0xFF), 0), (1, +1, (3, 0x21), 0x21),
        (2, -1, None, 0), (2, -1, (0, 0xFF), 0), (2, -1, (14, 0x80), 0x80),
        (0, +1, None, None),
    )
    for shift, move, flip, expect in cases:
        stream = bytearray(env.pattern[(i + move) % 16] for i in range(16))
        if flip:
            stream[flip[0]] ^= flip[1]
        dev.pattern = bytes(stream)
        dut.tr_cmp_shift.value = shift
        before = len(env.cpls)
        env.ops.append({"kind": OP_PAT, "cs": 0, "tmpl": TMPL_PAT_RD, "addr": 0, "len": 15,
                        "dest": DEST_CMP, "first": 1, "last": 1})
        await env.wait_cpls(before + 1)
        await env.wait_cycles(2)
        assert env.cpls[before][0] == CPL_OK
        if expect is None:
            # unshifted compare of a moved stream fails on every DQ that toggles
            want = 0
            for i in range(16):
                want |= stream[i] ^ env.pattern[i]
            assert env.cmps[-1] == want, f"fail vector {env.cmps[-1]:#x}, expected {want:#x}"
        else:
            assert env.cmps[-1] == expect, \
                f"shift {shift} flip {flip}: fail vector {env.cmps[-1]:#x}, expected {expect:#x}"
    dut.tr_cmp_shift.value = 0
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
    # the piece that timed out fails its entry, the piece chained behind it is only cut
    env = await start_env(dut, 29, timeout=12)
    env.phy.devices[0].never_toggle = True
    one = Entry(0, 0x1000, 48)
    two = Entry(0, 0x1030, 40)
    bursts = len(env.phy.devices[0].bursts)
    pushes = await env.read_chained([one, two])
    assert one.cpls == [(CPL_TIMEOUT, 0)], f"first entry {one.cpls}"
    assert two.cpls == [(CPL_CUT, 0), (CPL_TIMEOUT, 0)], f"second entry {two.cpls}"
    assert len(env.phy.devices[0].bursts) - bursts == 2, "the second entry was not resumed"
    assert len(pushes) == 11 and all(err for _, err in pushes), f"{len(pushes)} words"
    assert env.timeouts == 2

    line = Entry(0, 0x3018, 64, wrap_lg=6, dest=DEST_XIP, tag=1)
    env.cfg[0].wrap_lg = 6
    env.apply_cfg()
    mark = len(env.xw)
    await env.read(line)
    words = env.xw[mark:]
    assert [w[1] for w in words] == [3, 4, 5, 6, 7, 0, 1, 2], f"XIP words {[w[1] for w in words]}"
    assert all(w[0] == 1 and w[3] for w in words), "XIP words of a timed-out fill without error"
    assert env.timeouts == 3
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


def lead_of(env, cs=0):
    return lead_bytes(env.phy.rx_delay, env.cfg[cs].ck_div)


def check_starts(env, entry, bursts):
    """Each piece's burst starts at its word, or as a resume after a cut, at the lead start. A
    resume after a resume that got no byte of its range takes no lead."""
    assert len(bursts) == len(entry.pieces), f"{len(bursts)} bursts for {len(entry.pieces)} pieces"
    lead = lead_of(env, entry.cs)
    cpls = entry.cpls
    for index, (burst, piece) in enumerate(zip(bursts, entry.pieces)):
        want = piece["addr"] & ~1
        empty = index > 1 and cpls[index - 2][0] == CPL_CUT and cpls[index - 1] == (CPL_CUT, 0)
        if index and cpls[index - 1][0] == CPL_CUT and not empty:
            want = resume_start(piece["addr"], env.page_lg, lead)
        got = 2 * burst["waddr"]
        assert got == want, f"piece {index} at {piece['addr']:#x}: burst from {got:#x}, expected {want:#x}"


def check_pieces(entry, rsv, pushed, released):
    got = ([p["rsv"] for p in entry.pieces], [p["pushed"] for p in entry.pieces],
           [p["released"] for p in entry.pieces])
    assert got == (rsv, pushed, released), \
        f"entry at {entry.addr:#x}: reserved, pushed, released {got}, expected {(rsv, pushed, released)}"


@cocotb.test()
async def cut_last_piece_keeps_word(dut):
    # CS_MAX 200 at clk/2 and fixed latency 6 give 99 periods, 84 of them data. With 45 pause
    # beats first, the cut leaves 123 of 128 bytes, so word 0x78 is held for the resume.
    env = await start_env(dut, 50, cs_max=200)
    dev = env.phy.devices[0]
    pauses = set(range(40, 85))
    dev.pause_beats = pauses
    entry = Entry(0, 0x000, 128)
    await env.read(entry)
    data_periods = cut_periods(200, 2) - 3 - 12
    got = bytes_at_cut(0x000, 128, data_periods, pauses)
    assert got == 123
    assert entry.cpls == [(CPL_CUT, got), (CPL_OK, 128 - got)], f"completions {entry.cpls}"
    first_rsv = reservation(entry.order)
    rest_rsv = reservation(entry.order[got:])
    check_pieces(entry, [first_rsv, rest_rsv], [first_rsv - 1, rest_rsv], [1, 0])
    check_entry_words(entry, entry.pushes, env.model[0])
    assert dev.bursts[-2]["periods"] == cut_periods(200, 2)

    # the next read on the channel sees its own words, not a stray one
    dev.pause_beats = set()
    await read_and_check(env, Entry(0, 0x200, 40))
    env.check_phy()


@cocotb.test()
async def wrap_pieces_word_aligned(dut):
    # the CS wraps in 64 bytes, so 32-byte wraps run as linear pieces that end at the container end
    env = await start_env(dut, 51, wrap_lg=6)
    entry = Entry(0, 0x010, 32, wrap_lg=5)
    await env.read(entry, pieces=[16, 16])
    assert entry.cpls == [(CPL_OK, 16), (CPL_OK, 16)]
    check_pieces(entry, [2, 2], [2, 2], [0, 0])
    check_entry_words(entry, entry.pushes, env.model[0])

    # a start inside a word touches that word twice, once in each piece
    entry = Entry(0, 0x114, 32, wrap_lg=5)
    await env.read(entry, pieces=[12, 20])
    assert entry.cpls == [(CPL_OK, 12), (CPL_OK, 20)]
    check_pieces(entry, [2, 3], [2, 3], [0, 0])
    check_entry_words(entry, entry.pushes, env.model[0])
    env.check_phy()


@cocotb.test()
async def chained_behind_cut(dut):
    # E1 is cut with 123 bytes and E2, chained behind it, with none. E2 starts its entry, yet the
    # partial word of E1 must survive it for E1's resume.
    env = await start_env(dut, 52, cs_max=200)
    dev = env.phy.devices[0]
    pauses = set(range(40, 85))
    dev.pause_beats = pauses
    one = Entry(0, 0x000, 128)
    two = Entry(0, 0x080, 32)
    bursts = len(dev.bursts)
    got = bytes_at_cut(0x000, 128, cut_periods(200, 2) - 3 - 12, pauses)

    def calm():
        dev.pause_beats = set()

    await env.read_chained([one, two], between=calm)
    assert one.cpls == [(CPL_CUT, got), (CPL_OK, 128 - got)], f"first entry {one.cpls}"
    assert two.cpls == [(CPL_CUT, 0), (CPL_OK, 32)], f"second entry {two.cpls}"
    check_pieces(one, [16, 1], [15, 1], [1, 0])
    check_pieces(two, [4, 4], [0, 4], [4, 0])
    check_entry_words(one, one.pushes, env.model[0])
    check_entry_words(two, two.pushes, env.model[0])
    assert len(dev.bursts) - bursts == 3
    env.check_phy()


@cocotb.test()
async def chained_behind_timeout(dut):
    # E1 times out and fails, E2 chained behind it is cut with no byte and stays healthy. Its
    # resume counts afresh, so the five pause words at its start are no timeout.
    env = await start_env(dut, 53, timeout=12)
    dev = env.phy.devices[0]
    dev.never_toggle = True
    one = Entry(0, 0x1000, 48)
    two = Entry(0, 0x1030, 40)

    def recover():
        dev.never_toggle = False
        dev.pause_beats = set(range(10))

    await env.read_chained([one, two], between=recover)
    assert one.cpls == [(CPL_TIMEOUT, 0)], f"first entry {one.cpls}"
    assert two.cpls == [(CPL_CUT, 0), (CPL_OK, 40)], f"second entry {two.cpls}"
    check_entry_words(one, one.pushes, env.model[0], expect_err=True)
    assert all(err for _, err in one.pushes)
    check_entry_words(two, two.pushes, env.model[0])
    assert env.timeouts == 1
    env.check_phy()


@cocotb.test()
async def late_pause_cut(dut):
    # Receive delay 10 at clk/2: the word of a late pause comes back after the last planned
    # period, so the burst ends on time and the piece is cut with the bytes that came. After an
    # odd number of pause beats one more period reads one beat past the piece, which is allowed
    # only for a wanted byte and inside the page (1 KB here). A resume whose first missing byte
    # lies in the lead starts at the lead start.
    env = await start_env(dut, 54, rx_delay=10)
    dev = env.phy.devices[0]
    cut, ok = CPL_CUT, CPL_OK
    cases = (
        (0x3C0, 64, {62, 63}, cut),  # pause in the last period, page end
        (0x7F0, 16, {15}, cut),  # last beat, page end
        (0xBC1, 63, {60, 61}, cut),  # late pause, odd start, page end
        (0x1000, 64, {56, 57, 58}, cut),  # late pauses seen after the last planned period
        (0x2000, 64, {10, 11}, ok),  # early pause, one more period
        (0x13C0, 64, {20}, cut),  # one byte owed at the page end
        (0x17C0, 63, {20}, ok),  # the owed byte is beyond the piece, no further period
        (0x1BC1, 63, {20}, cut),  # one byte owed at the page end, odd start
        (0x1E00, 64, {20}, ok),  # one byte owed inside the page: one more period
    )
    for addr, count, pauses, expect in cases:
        dev.pause_beats = pauses
        bursts = len(dev.bursts)
        entry = Entry(0, addr, count)
        await env.read(entry)
        dev.pause_beats = set()
        first = dev.bursts[bursts]
        planned = ((addr & 1) + count + 1) // 2
        end = addr + count - 1
        page_end = (end | 1) % (1 << env.page_lg) == (1 << env.page_lg) - 1
        span = 2 * planned + (0 if page_end or not end & 1 else 1)
        status, got = entry.cpls[0]
        assert status == expect, f"{addr:#x}: completions {entry.cpls}"
        assert first["stream"] <= span, f"{addr:#x}: the burst read {first['stream']} beats"
        assert first["data_periods"] <= planned + (len(pauses) + 1) // 2
        assert first["periods"] == 3 + 12 + first["data_periods"], "gap or extra period"
        assert first["low_cycles"] == 2 * first["periods"] + 1
        if status == CPL_CUT:
            sent = first["stream"] - (addr & 1)
            assert got == min(sent, count) == bytes_at_cut(addr, count, planned, pauses), \
                f"{addr:#x}: cut with {got} bytes, device sent {sent}"
        check_entry_words(entry, entry.pushes, env.model[0])
        check_starts(env, entry, dev.bursts[bursts:])
    env.check_phy()


@cocotb.test()
async def short_silent_piece_variable(dut):
    # Variable latency without collision: the timeout counts from CA + LAT. A two-byte piece at the
    # page end that never toggles gets one data period in its first burst, which counts one word.
    # Its resume starts the lead before the page end. The device stays on the lead's first byte,
    # so the resume clocks on without a gap and counts a fresh timeout.
    timeout = 4
    env = await start_env(dut, 55, var_lat=1, lat=6, timeout=timeout, rx_delay=10)
    dev = env.phy.devices[1]
    dev.never_toggle = True
    bursts = len(dev.bursts)
    entry = Entry(1, 0x3FE, 2)
    await env.read(entry, max_pieces=3 * timeout)
    await env.wait_idle()
    assert entry.cpls == [(CPL_CUT, 0), (CPL_TIMEOUT, 0)], f"{entry.cpls}"
    first, resume = dev.bursts[bursts:]
    assert first["data_periods"] == 1 and resume["data_periods"] >= timeout
    check_starts(env, entry, dev.bursts[bursts:])
    assert not resume["waits"], f"the resume stopped CK: {resume['waits']}"
    assert {b["lat_count"] for b in dev.bursts} == {6}
    dev.never_toggle = False
    await read_and_check(env, Entry(1, 0x3FE, 2))
    env.check_phy()


@cocotb.test()
async def cs_limit_exact(dut):
    # a burst holds (CS_MAX - 1) // K periods, so CS# is low for at most CS_MAX cycles
    env = await start_env(dut, 56)
    dev = env.phy.devices[0]
    pauses = set(range(100, 140))
    for ck_div, cs_max in ((0, 1332), (0, 1333), (1, 1332), (1, 1333)):
        k = 4 if ck_div else 2
        for c in env.cfg:
            c.ck_div = ck_div
            c.cs_max = cs_max
        env.apply_cfg()
        limit = cut_periods(cs_max, k)
        count = 2 * ((cs_max >> (1 + ck_div)) - (4 + 12 + 1))
        addr = 0x2000
        dev.pause_beats = pauses
        bursts = len(dev.bursts)
        entry = Entry(0, addr, count)
        await env.read(entry, max_pieces=4)
        dev.pause_beats = set()
        first = dev.bursts[bursts]
        got = bytes_at_cut(addr, count, limit - 15, pauses)
        assert entry.cpls == [(CPL_CUT, got), (CPL_OK, count - got)], f"{cs_max}/{k}: {entry.cpls}"
        assert first["periods"] == limit, f"{cs_max}/{k}: {first['periods']} periods"
        assert first["low_cycles"] == limit * k + 1 <= cs_max
        check_entry_words(entry, entry.pushes, env.model[0])
    env.check_phy()


@cocotb.test()
async def odd_start_pieces(dut):
    # CS_MAX 41 leaves 5 data periods. A piece at an odd start counts only its own bytes.
    env = await start_env(dut, 57)
    dev = env.phy.devices[0]
    bursts = len(dev.bursts)
    entry = await read_and_check(env, Entry(0, 0x001, 2))
    assert entry.cpls == [(CPL_OK, 2)]
    assert dev.bursts[bursts]["data_periods"] == 2

    for c in env.cfg:
        c.cs_max = 41
    env.apply_cfg()
    data_periods = cut_periods(41, 2) - 15
    entry = Entry(0, 0x101, 30)
    expect = []
    pos = 0
    while pos < entry.count:
        left = entry.count - pos
        got = bytes_at_cut(entry.addr + pos, left, data_periods, set())
        expect.append((CPL_OK, left) if got == left else (CPL_CUT, got))
        pos += got
    assert expect[0] == (CPL_CUT, 9)
    await read_and_check(env, entry)
    assert entry.cpls == expect, f"completions {entry.cpls}, expected {expect}"
    addrs = [p["addr"] for p in entry.pieces]
    assert addrs[1] == 0x10A, f"resumed at {addrs[1]:#x}"
    env.check_phy()


@cocotb.test()
async def reset_codes(dut):
    # in reset every deskew code is at home (16) and the strobe code is 0
    env = await start_env(dut, 58)
    home = sum(16 << (5 * i) for i in range(8))
    await read_and_check(env, Entry(0, 0x40, 16))
    dut.rst_n.value = 0
    env.phy.controller_reset()
    await env.wait_cycles(2)
    assert int(dut.phy_deskew_code.value) == home, f"deskew {int(dut.phy_deskew_code.value):#x}"
    assert int(dut.phy_strobe_code.value) == 0
    dut.rst_n.value = 1
    env.check_phy()


@cocotb.test()
async def resume_without_progress(dut):
    # The device pauses the first beat of every burst. A one-byte read at an odd address then gets
    # only the dropped even byte in its first burst. Inside a page its resume clocks on past the
    # pause and gets the byte.
    timeout = 6
    env = await start_env(dut, 59, timeout=timeout)
    dev = env.phy.devices[0]
    dev.pause_beats = {0}
    entry = await read_and_check(env, Entry(0, 0x101, 1))
    assert entry.cpls == [(CPL_CUT, 0), (CPL_OK, 1)], f"{entry.cpls}"

    # At the page end the resume starts the lead before the page end. The paused first beat leaves
    # the device one byte behind, so the resume emits the lead's periods back to back and stops CK
    # until its words are back. The device then sits on the last byte of the page, which comes in
    # the first beat of one more period whose second beat reads the first byte of the next page.
    lead = lead_of(env)
    bursts = len(dev.bursts)
    entry = await read_and_check(env, Entry(0, 0x3FF, 1), max_pieces=3 * timeout)
    await env.wait_idle()
    assert entry.cpls == [(CPL_CUT, 0), (CPL_OK, 1)], f"{entry.cpls}"
    check_starts(env, entry, dev.bursts[bursts:])
    resume = dev.bursts[bursts + 1]
    assert resume["data_periods"] == lead // 2 + 1 and resume["stream"] == lead + 1, \
        f"{resume['data_periods']} data periods, {resume['stream']} beats read"

    # inside a page the byte owed after the pause comes with one more period
    bursts = len(dev.bursts)
    entry = await read_and_check(env, Entry(0, 0x200, 64))
    assert entry.cpls == [(CPL_OK, 64)] and len(dev.bursts) == bursts + 1
    dev.pause_beats = set()
    env.check_phy()


@cocotb.test()
async def pattern_read_keeps_cut_word(dut):
    # A pattern read between a piece cut inside a buffer word and its resume must leave the bytes
    # that the cut piece placed in that word: a system read (word 0x78 holds 3 of its bytes after
    # the cut) and an XIP line fill (word 7 of the line holds 3 bytes).
    env = await start_env(dut, 60, cs_max=200)
    dev = env.phy.devices[0]
    dev.pause_beats = set(range(40, 85))
    patterns = []

    async def probe():
        patterns.append(len(env.cmps))
        await env.pattern_read(0, 8)
        await env.pattern_read(1, 16)

    entry = Entry(0, 0x000, 128)
    await env.read(entry, between=probe)
    got = bytes_at_cut(0x000, 128, cut_periods(200, 2) - 3 - 12, dev.pause_beats)
    assert got == 123 and entry.cpls == [(CPL_CUT, got), (CPL_OK, 128 - got)], f"{entry.cpls}"
    assert patterns, "no pattern read ran between the cut and the resume"
    check_entry_words(entry, entry.pushes, env.model[0])

    for c in env.cfg:
        c.cs_max = 101
    env.apply_cfg()
    dev.pause_beats = set(range(20, 31))
    line = Entry(0, 0x2440, 64, dest=DEST_XIP, tag=3)
    mark = len(env.xw)
    await env.read(line, between=probe)
    got = bytes_at_cut(0x2440, 64, cut_periods(101, 2) - 3 - 12, dev.pause_beats)
    assert got == 59 and line.cpls == [(CPL_CUT, got), (CPL_OK, 64 - got)], f"{line.cpls}"
    words = env.xw[mark:]
    assert [w[1] for w in words] == list(range(8)), f"XIP words {[w[1] for w in words]}"
    for tag, word, data, err in words:
        expect = int.from_bytes(env.model[0][0x2440 + 8 * word:0x2448 + 8 * word], "little")
        assert tag == 3 and not err and data == expect, \
            f"XIP word {word}: {data:#018x}, expected {expect:#018x}"
    assert len(patterns) == 2
    dev.pause_beats = set()
    env.check_phy()


@cocotb.test()
async def short_piece_pause(dut):
    # TIMEOUT 12 and no device wrap: a 16-byte wrap started in the second half of its container
    # runs as two linear pieces of 4 words. In every burst the device gives one data beat and then
    # pauses for 10 beats (5 words), so the first burst of a piece ends before its pause has come
    # back. No pause is 12 words long, so the read completes with every byte and no timeout.
    env = await start_env(dut, 61, timeout=12, rx_delay=10)
    dev = env.phy.devices[0]
    dev.pause_beats = set(range(1, 11))
    for addr, count, wrap_lg in ((0x1238, 16, 4), (0x1348, 16, 4), (0x1401, 7, 0)):
        entry = Entry(0, addr, count, wrap_lg=wrap_lg)
        await env.read(entry, max_pieces=8)
        statuses = [c[0] for c in entry.cpls]
        assert CPL_TIMEOUT not in statuses and statuses[-1] == CPL_OK, f"{addr:#x}: {entry.cpls}"
        assert sum(got for _, got in entry.cpls) == count, f"{addr:#x}: {entry.cpls}"
        check_entry_words(entry, entry.pushes, env.model[0])
    await env.wait_idle()
    assert env.timeouts == 0
    dev.pause_beats = set()
    env.check_phy()


@cocotb.test()
async def resume_trailing_words(dut):
    # A resume clocks on until its byte has come back, so at receive delay 10 several words return
    # after the piece is complete. They bring no byte of any piece and must not count toward a
    # TIMEOUT of 3.
    env = await start_env(dut, 62, timeout=3, rx_delay=10)
    dev = env.phy.devices[0]
    dev.pause_beats = {0}
    bursts = len(dev.bursts)
    entry = await read_and_check(env, Entry(0, 0x101, 1))
    await env.wait_idle()
    assert entry.cpls == [(CPL_CUT, 0), (CPL_OK, 1)], f"{entry.cpls}"
    assert dev.bursts[bursts + 1]["data_periods"] > 4, "the resume took no period past its byte"
    assert env.timeouts == 0
    dev.pause_beats = set()


@cocotb.test()
async def hmin_of_ending_cs(dut):
    # after a burst both CS# stay high for max(HMIN, 1) cycles of the CS that ended it
    env = await start_env(dut, 60, rx_delay=4)
    env.cfg[0].hmin = 15
    env.cfg[1].hmin = 0
    env.apply_cfg()
    for i in range(8):
        cs = i % 2
        env.queue_write(Entry(cs, 0x400 + 0x20 * i, 16, write=True))
    await env.wait_idle()
    bursts = sorted((b["start"], b["start"] + b["low_cycles"], cs)
                    for cs, dev in enumerate(env.phy.devices) for b in dev.bursts)
    assert len(bursts) == 8, f"{len(bursts)} bursts"
    for (_, rise, cs), (fall, _, _) in zip(bursts, bursts[1:]):
        least = max(env.cfg[cs].hmin, 1)
        assert fall - rise >= least, f"CS# high {fall - rise} cycles after a CS{cs} burst, minimum {least}"
    env.check_memory()
    env.check_phy()


@cocotb.test()
async def page_end_pause_first_beat(dut):
    # 512-byte pages, TIMEOUT 12 and receive delay 10. Every read burst pauses RWDS for 1 to 16
    # beats right after its first data beat, so no pause reaches 12 words and every read that ends
    # at a page end must complete with its data. Only a resume may stop CK with CS# low, and no
    # burst may clock more than one beat past the page end. A resume starts at the lead start when
    # its first missing byte lies in the lead, and clocks through its pause. Only an odd pause
    # leaves the page's last byte to one more period after a gap.
    env = await start_env(dut, 63, timeout=12, rx_delay=10)
    env.page_lg = 9
    page = 1 << env.page_lg
    dev = env.phy.devices[0]
    rng = env.rng
    holds = tails = 0
    for ck_div, var_lat in ((0, 0), (1, 0), (0, 1), (1, 1)):
        k = 4 if ck_div else 2
        for c in env.cfg:
            c.ck_div = ck_div
            c.var_lat = var_lat
        env.apply_cfg()
        for pause in range(1, 17):
            dev.pause_beats = set(range(1, 1 + pause))
            for count in (8, rng.randint(9, 64)):
                end = page * rng.randrange(1, (len(dev.mem) // page) - 1)
                entry = Entry(0, end - count, count)
                what = f"ck_div {ck_div} var_lat {var_lat} pause {pause}: {count} bytes at {entry.addr:#x}"
                bursts = len(dev.bursts)
                await env.read(entry, max_pieces=16)
                await env.wait_idle()
                statuses = [c[0] for c in entry.cpls]
                assert CPL_TIMEOUT not in statuses and statuses[-1] == CPL_OK, f"{what}: {entry.cpls}"
                assert sum(got for _, got in entry.cpls) == count, f"{what}: {entry.cpls}"
                check_entry_words(entry, entry.pushes, env.model[0])
                check_starts(env, entry, dev.bursts[bursts:])
                for index, burst in enumerate(dev.bursts[bursts:]):
                    assert pause % 2 or not burst["waits"], f"{what}: burst {index} stopped CK {burst['waits']}"
                    start = 2 * burst["waddr"]
                    past = start + burst["stream"] - end
                    assert past <= 1, f"{what}: burst {index} from {start:#x} read {past} bytes past the page"
                    tails += past == 1
                    waited = burst["low_cycles"] - (k * burst["periods"] + 1)
                    gaps = [cycles for _, cycles in burst["waits"]] + [waited - sum(c for _, c in burst["waits"])]
                    assert min(gaps) >= 0, f"{what}: burst {index} held CS# low {burst['low_cycles']} cycles"
                    assert max(gaps) <= env.phy.rx_delay + 2, f"{what}: burst {index} stopped CK for {gaps}"
                    if index == 0:
                        assert waited == 0, f"{what}: the first burst stopped CK for {waited} cycles"
                    holds += waited > 0
            dev.pause_beats = set()
    await env.wait_idle()
    assert env.timeouts == 0
    assert holds and tails, f"{holds} resumes stopped CK, {tails} read one beat past the page"
    env.check_phy()


@cocotb.test()
async def page_end_pause_short_limit(dut):
    # A pause of 15 beats after the first data beat stays under TIMEOUT 12 words. The first burst
    # gets every byte but the last of the page. Its resume starts the lead before the page end and
    # meets the pause on the lead's second byte, so it clocks through it. Being odd, the pause
    # leaves the last byte to one more period after the words are back. CS_MAX 1333 and 80 at
    # clk/2 leave 651 and 24 periods after CA and latency, held ones included.
    env = await start_env(dut, 64, timeout=12, rx_delay=10)
    env.page_lg = 9
    dev = env.phy.devices[0]
    for cs_max in (1333, 80):
        for c in env.cfg:
            c.cs_max = cs_max
        env.apply_cfg()
        dev.pause_beats = set(range(1, 16))
        bursts = len(dev.bursts)
        entry = Entry(0, 0x2BE7, 25)
        await env.read(entry, max_pieces=16)
        await env.wait_idle()
        dev.pause_beats = set()
        statuses = [c[0] for c in entry.cpls]
        assert CPL_TIMEOUT not in statuses and statuses[-1] == CPL_OK, f"CS_MAX {cs_max}: completions {entry.cpls}"
        check_entry_words(entry, entry.pushes, env.model[0])
        check_starts(env, entry, dev.bursts[bursts:])
    env.check_phy()


# RESUME LEAD AT A PAGE END
def lat_periods(env, cs=0, collide=False):
    cfg = env.cfg[cs]
    return cfg.lat if cfg.var_lat and not collide else 2 * cfg.lat


def limit_for(env, data_periods, cs=0, collide=False):
    """CS_MAX that leaves the given data periods after CA and latency."""
    k = 4 if env.cfg[cs].ck_div else 2
    return k * (3 + lat_periods(env, cs, collide) + data_periods) + 1


async def lead_resume(env, end, pause, missing, resume_pause=None, collide=False):
    """A read ending at the page end at byte end - 1. The device pauses right after the first data
    beat of every burst, and the CS# limit cuts the first burst with missing bytes left, so the
    resume starts at the lead start and must clock through its own pause.
    """
    dev = env.phy.devices[0]
    k = 4 if env.cfg[0].ck_div else 2
    data_periods = cut_periods(env.cfg[0].cs_max, k) - 3 - lat_periods(env, 0, collide)
    assert (pause + missing) % 2 == 0 and end % (1 << env.page_lg) == 0
    count = 2 * data_periods - pause + missing
    entry = Entry(0, end - count, count)
    pauses = set(range(1, 1 + pause))
    got = bytes_at_cut(entry.addr, count, data_periods, pauses)
    lead = lead_of(env)
    first_missing = entry.addr + got
    what = f"{count} bytes at {entry.addr:#x}, pause {pause}, lead {lead}"
    assert end - lead < first_missing & ~1, f"{what}: no lead before byte {first_missing:#x}"
    if resume_pause is None:
        resume_pause = pause

    async def resume_pauses():
        dev.pause_beats = set(range(1, 1 + resume_pause))

    dev.collide_all = collide
    dev.pause_beats = pauses
    bursts = len(dev.bursts)
    timeouts = env.timeouts
    await env.read(entry, max_pieces=8, between=resume_pauses)
    await env.wait_idle()
    dev.pause_beats = set()
    dev.collide_all = False
    assert entry.cpls == [(CPL_CUT, got), (CPL_OK, missing)], f"{what}: completions {entry.cpls}"
    assert env.timeouts == timeouts, f"{what}: timeout"
    check_entry_words(entry, entry.pushes, env.model[0])
    check_starts(env, entry, dev.bursts[bursts:])
    resume = dev.bursts[bursts + 1]
    assert resume_pause % 2 or not resume["waits"], f"{what}: the resume stopped CK {resume['waits']}"
    assert resume["stream"] == lead + resume_pause % 2, f"{what}: the resume read {resume['stream']} bytes"
    return entry, resume


@cocotb.test()
async def page_end_customer_case(dut):
    # Fixed latency 6, 512-byte pages, CS_MAX 66 and TIMEOUT 12 at clk/2 with receive delay 10.
    # The device pauses 18 beats after the first data beat of every read burst. The 24-byte read
    # up to the page end at 0xDFF gets 16 bytes in 17 data periods. Its resume carries the lead,
    # the 9-word pause and the last 8 bytes, which must fit the limit.
    env = await start_env(dut, 65, lat=6, cs_max=66, timeout=12, hmin=2, rx_delay=10)
    env.page_lg = 9
    env.apply_cfg()
    entry, resume = await lead_resume(env, 0xE00, 18, 8)
    assert (entry.addr, entry.count) == (0xDE8, 24)
    assert resume["low_cycles"] <= 66
    env.check_phy()


@cocotb.test()
async def page_end_lead_quarter(dut):
    env = await start_env(dut, 66, ck_div=1, timeout=12, rx_delay=10)
    env.page_lg = 9
    lead = lead_of(env)
    for c in env.cfg:
        c.cs_max = limit_for(env, (lead + 8) // 2 + 2)
    env.apply_cfg()
    await lead_resume(env, 0x1600, 8, 2 * (lead // 4))
    env.check_phy()


@cocotb.test()
async def page_end_lead_variable(dut):
    # Variable latency 6, without and with a refresh collision, so the timeout starts at CA + LAT
    # and at CA + 2*LAT
    env = await start_env(dut, 67, var_lat=1, lat=6, timeout=12, rx_delay=7)
    env.page_lg = 9
    lead = lead_of(env)
    for collide in (False, True):
        for c in env.cfg:
            c.cs_max = limit_for(env, (lead + 10) // 2 + 2, collide=collide)
        env.apply_cfg()
        await lead_resume(env, 0x1A00 + 0x400 * collide, 10, 2 * (lead // 4), collide=collide)
    counts = sorted({b["lat_count"] for b in env.phy.devices[0].bursts})
    assert counts == [6, 12], f"device latency counts seen: {counts}"
    env.check_phy()


@cocotb.test()
async def page_end_lead_odd_missing(dut):
    # A pause of 7 beats leaves the first missing byte odd. The lead runs up to it, the even byte
    # below it included, and the resume pauses 6 beats.
    env = await start_env(dut, 68, timeout=12, rx_delay=10)
    env.page_lg = 9
    lead = lead_of(env)
    for c in env.cfg:
        c.cs_max = limit_for(env, (lead + 6) // 2 + 2)
    env.apply_cfg()
    entry, _ = await lead_resume(env, 0x2200, 7, 2 * (lead // 4) - 1, resume_pause=6)
    assert entry.pieces[1]["addr"] & 1, f"first missing byte {entry.pieces[1]['addr']:#x}"
    env.check_phy()


@cocotb.test()
async def page_end_lead_not_counted(dut):
    # The pause of 10 beats gives 4 words without a byte, under TIMEOUT 5. With the lead the
    # resume also returns words with lead bytes only. Counted as well, they would reach TIMEOUT
    # before the first missing byte comes, so the read completes only if they leave the count.
    timeout = 5
    env = await start_env(dut, 69, timeout=timeout, rx_delay=10)
    env.page_lg = 9
    lead = lead_of(env)
    data_periods = (lead + 10) // 2 + 2
    for c in env.cfg:
        c.cs_max = limit_for(env, data_periods)
    env.apply_cfg()
    pauses = set(range(1, 11))
    end = 0x2600
    kinds = word_kinds(end - lead, end - 2, end - 1, pauses, data_periods)
    before_range = kinds[:kinds.index("range")]
    assert timeout_peak(kinds) < timeout <= len(before_range), f"lead {lead}: words {kinds}"
    await lead_resume(env, end, 10, 2)
    env.check_phy()


@cocotb.test()
async def page_end_silent_short_limit(dut):
    # The CS# limit leaves the lead's periods and two more, under TIMEOUT 24 (above D, which a commit
    # refuses, so that the limit cuts every resume before its count ends it). The first resume of
    # a 4-byte piece at the page end starts at the lead start, is cut with no byte of its range and
    # counts from zero. A device that never drives RWDS gives it one counted word per data period.
    # One that gives only the first data beat brings a lead byte in the first word, which leaves
    # the count, and so gives one less. Every later resume takes no lead, counts at least one word
    # and carries the count on, so the read ends in a timeout.
    timeout = 24
    env = await start_env(dut, 70, timeout=timeout, rx_delay=10)
    env.page_lg = 9
    dev = env.phy.devices[0]
    data_periods = lead_of(env) // 2 + 2
    cs_max = limit_for(env, data_periods)
    for c in env.cfg:
        c.cs_max = cs_max
    env.apply_cfg()
    for never, first_cpl, counted in ((True, (CPL_CUT, 0), data_periods),
                                      (False, (CPL_CUT, 1), data_periods - 1)):
        dev.never_toggle = never
        dev.pause_beats = set() if never else set(range(1, 1 << 12))
        bursts = len(dev.bursts)
        timeouts = env.timeouts
        entry = Entry(0, 0x2DFC if never else 0x31FC, 4)
        await env.read(entry, max_pieces=2 + timeout - counted)
        await env.wait_idle()
        dev.never_toggle = False
        dev.pause_beats = set()
        what = f"never toggles {never}: completions {entry.cpls}"
        assert entry.cpls[0] == first_cpl and entry.cpls[-1] == (CPL_TIMEOUT, 0), what
        assert all(cpl == (CPL_CUT, 0) for cpl in entry.cpls[1:-1]) and len(entry.cpls) > 2, what
        assert env.timeouts == timeouts + 1
        check_entry_words(entry, entry.pushes, env.model[0], expect_err=True)
        assert all(err for _, err in entry.pushes)
        check_starts(env, entry, dev.bursts[bursts:])
        led = dev.bursts[bursts + 1]
        assert not led["waits"], f"never toggles {never}: the resume stopped CK {led['waits']}"
        assert led["data_periods"] == data_periods
        assert all(burst["low_cycles"] <= cs_max for burst in dev.bursts[bursts:])
    env.check_phy()


@cocotb.test()
async def page_end_lead_fit(dut):
    # The CS# limit leaves exactly the data periods that the resume with the lead needs to sit out
    # a pause right after its first data beat, and then one less. With exactly enough the resume
    # completes the read. With one less it is cut, and the read must still end.
    env = await start_env(dut, 75, timeout=12, rx_delay=10)
    env.page_lg = 9
    dev = env.phy.devices[0]
    end = 0x800
    for ck_div, pause in ((0, 2), (0, 9), (0, 14), (0, 15), (1, 6), (1, 7)):
        for c in env.cfg:
            c.ck_div = ck_div
        lead = lead_of(env)
        need = lead_fit_periods(pause, lead)
        for data_periods in (need, need - 1):
            for c in env.cfg:
                c.cs_max = limit_for(env, data_periods)
            env.apply_cfg()
            missing = 3 if pause % 2 else 2
            count = 2 * data_periods - pause + missing
            entry = Entry(0, end - count, count)
            what = f"ck_div {ck_div} pause {pause}, {data_periods} data periods for {need}"
            pauses = set(range(1, 1 + pause))
            dev.pause_beats = pauses
            bursts = len(dev.bursts)
            timeouts = env.timeouts
            await env.read(entry, max_pieces=48)
            await env.wait_idle()
            dev.pause_beats = set()
            got = bytes_at_cut(entry.addr, count, data_periods, pauses)
            assert entry.cpls[0] == (CPL_CUT, got) and got == count - missing, f"{what}: {entry.cpls}"
            check_starts(env, entry, dev.bursts[bursts:])
            if data_periods == need:
                assert entry.cpls == [(CPL_CUT, got), (CPL_OK, missing)], f"{what}: {entry.cpls}"
                assert env.timeouts == timeouts, f"{what}: timeout"
                check_entry_words(entry, entry.pushes, env.model[0])
            else:
                statuses = [cpl[0] for cpl in entry.cpls]
                assert statuses[1] == CPL_CUT and statuses[-1] in (CPL_OK, CPL_TIMEOUT), f"{what}: {entry.cpls}"
                check_entry_words(entry, entry.pushes, env.model[0], expect_err=statuses[-1] == CPL_TIMEOUT)
                dut._log.info("%s: completions %s", what, entry.cpls)
            end += 0x200
    env.check_phy()


@cocotb.test()
async def page_end_lead_edge(dut):
    # First missing bytes two and one bytes before the lead start take no lead: the resume starts
    # at the missing byte's word, as away from a page end. Two bytes after the lead start it takes
    # a 2-byte lead. The CS# limit cuts the first burst, whose pause of one beat leaves the first
    # missing byte odd, and the resume runs without a pause.
    env = await start_env(dut, 71, timeout=12, rx_delay=10)
    env.page_lg = 9
    dev = env.phy.devices[0]
    lead = lead_of(env)
    data_periods = lead // 2 + 4
    for c in env.cfg:
        c.cs_max = limit_for(env, data_periods)
    env.apply_cfg()
    for end, pause, offset, start in ((0x2A00, 0, -2, -2), (0x2E00, 1, -1, -2), (0x3200, 0, 2, 0)):
        first_missing = end - lead + offset
        addr = first_missing - (2 * data_periods - pause)
        entry = Entry(0, addr, end - addr)
        dev.pause_beats = set(range(1, 1 + pause))

        async def calm():
            dev.pause_beats = set()

        bursts = len(dev.bursts)
        await env.read(entry, max_pieces=4, between=calm)
        await env.wait_idle()
        dev.pause_beats = set()
        got = first_missing - addr
        assert entry.cpls == [(CPL_CUT, got), (CPL_OK, end - first_missing)], f"{addr:#x}: {entry.cpls}"
        check_entry_words(entry, entry.pushes, env.model[0])
        check_starts(env, entry, dev.bursts[bursts:])
        resume = dev.bursts[bursts + 1]
        assert 2 * resume["waddr"] == end - lead + start, f"{addr:#x}: resume from {2 * resume['waddr']:#x}"
        assert resume["stream"] == lead - start, f"{addr:#x}: the resume read {resume['stream']} bytes"
    assert env.timeouts == 0
    env.check_phy()


@cocotb.test()
async def page_end_lead_xip(dut):
    # An XIP line fill that ends at the page end, cut by an 8-beat pause with 6 bytes left. The
    # resume's lead bytes must reach no line word and no read-buffer word.
    env = await start_env(dut, 74, timeout=12, rx_delay=10)
    env.page_lg = 9
    dev = env.phy.devices[0]
    for c in env.cfg:
        c.cs_max = limit_for(env, 33)
    env.apply_cfg()
    pauses = set(range(1, 9))
    dev.pause_beats = pauses
    line = Entry(0, 0x1FC0, 64, wrap_lg=6, dest=DEST_XIP, tag=4)
    mark = len(env.xw)
    pushes = len(env.pushes)
    bursts = len(dev.bursts)
    await env.read(line, max_pieces=4)
    await env.wait_idle()
    dev.pause_beats = set()
    got = bytes_at_cut(0x1FC0, 64, 33, pauses)
    assert line.cpls == [(CPL_CUT, got), (CPL_OK, 64 - got)] and 64 - got < lead_of(env), f"{line.cpls}"
    check_starts(env, line, dev.bursts[bursts:])
    assert 2 * dev.bursts[bursts + 1]["waddr"] == 0x2000 - lead_of(env)
    words = env.xw[mark:]
    assert [w[1] for w in words] == list(range(8)), f"XIP words {[w[1] for w in words]}"
    for tag, word, data, err in words:
        expect = int.from_bytes(env.model[0][0x1FC0 + 8 * word:0x1FC8 + 8 * word], "little")
        assert tag == 4 and not err and data == expect, \
            f"XIP word {word}: {data:#018x}, expected {expect:#018x}"
    assert len(env.pushes) == pushes, "an XIP fill reached the read buffer"
    env.check_phy()


@cocotb.test()
async def odd_start_drop_not_counted(dut):
    # An odd start whose first word brings only the dropped even byte, then TIMEOUT - 1 words
    # without a byte. The dropped byte leaves the count, so the count peaks one short of TIMEOUT
    # and the read completes in its first burst.
    timeout = 6
    env = await start_env(dut, 73, timeout=timeout, rx_delay=10)
    dev = env.phy.devices[0]
    pauses = set(range(1, 2 * timeout))
    kinds = word_kinds(0x1100, 0x1101, 0x1128, pauses, 32)
    assert kinds[0] == "other" and timeout_peak(kinds) == timeout - 1, f"words {kinds}"
    dev.pause_beats = pauses
    bursts = len(dev.bursts)
    entry = await read_and_check(env, Entry(0, 0x1101, 40))
    await env.wait_idle()
    dev.pause_beats = set()
    assert entry.cpls == [(CPL_OK, 40)], f"completions {entry.cpls}"
    assert len(dev.bursts) == bursts + 1 and env.timeouts == 0
    env.check_phy()


@cocotb.test()
async def page_end_lead_over_limit(dut):
    # CS_MAX 41 with fixed latency 6 gives D = 3 (6-byte pieces) and 5 data periods, TIMEOUT 3, a
    # setting a commit accepts. The lead is 16 bytes, more than a burst carries. A 6-byte piece at
    # the page end gets its 3 periods, whose 5-beat pause is still in flight when the burst ends.
    # The resume with the lead brings lead bytes only and is cut with none of its range, so the
    # next resume takes no lead and continues its count. With the pause in the first burst only it
    # completes the piece. With the pause in every burst the carried count ends it in a timeout,
    # which the limit allows.
    timeout = 3
    env = await start_env(dut, 72, cs_max=41, timeout=timeout, rx_delay=10)
    env.page_lg = 9
    env.apply_cfg()
    dev = env.phy.devices[0]
    data_periods = cut_periods(41, 2) - 15
    lead = lead_of(env)
    for every in (False, True):
        pauses = set(range(1, 6))
        dev.pause_beats = pauses

        async def calm():
            if not every:
                dev.pause_beats = set()

        bursts = len(dev.bursts)
        entry = Entry(0, 0x2DFA + 0x400 * every, 6)
        end = entry.addr + 5
        got = bytes_at_cut(entry.addr, 6, 3, pauses)
        first_missing = entry.addr + got
        resume_pauses = pauses if every else set()
        led = word_kinds(end + 1 - lead, first_missing, end, resume_pauses, data_periods)
        assert "range" not in led, f"the lead resume reaches its range: {led}"
        plain = word_kinds(first_missing & ~1, first_missing, end, resume_pauses, data_periods)
        carried = timeout_counts(led)[-1]
        last = (CPL_TIMEOUT, 0) if timeout_peak(plain, carried) >= timeout else (CPL_OK, 6 - got)
        assert last[0] == (CPL_TIMEOUT if every else CPL_OK)

        await env.read(entry, max_pieces=8, between=calm)
        await env.wait_idle()
        dev.pause_beats = set()
        expect = [(CPL_CUT, got), (CPL_CUT, 0), last]
        starts = [hex(2 * burst["waddr"]) for burst in dev.bursts[bursts:]]
        assert entry.cpls == expect, f"{entry.addr:#x}: {entry.cpls}, expected {expect}, bursts from {starts}"
        check_entry_words(entry, entry.pushes, env.model[0], expect_err=last[0] == CPL_TIMEOUT)
        check_starts(env, entry, dev.bursts[bursts:])
    assert env.timeouts == 1
    env.check_phy()
