"""Random push, pop, reservation and clock-gating traffic on both channel buffers."""
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

from buf_model import DEPTH, FifoModel, ReadBufModel

CLK_NS = 3
WATCHDOG_CYCLES = 40000

# Phases of (push probability, pop probability, gate-off probability)
PHASES = [
    (0.9, 0.1, 0.3),  # fill to full
    (0.5, 0.5, 0.2),
    (0.1, 0.9, 0.3),  # drain to empty
    (0.7, 0.7, 0.0),
    (0.3, 0.3, 0.6),  # sparse, mostly gated
    (1.0, 0.0, 0.0),
    (0.0, 1.0, 0.0),
]


def setup(dut):
    for name in ("wb_gate_en", "rb_gate_en", "wb_push", "wb_pop", "rb_rsv_valid",
                 "rb_push", "rb_push_err", "rb_rel_valid", "rb_pop"):
        getattr(dut, name).value = 0
    dut.wb_push_data.value = 0
    dut.wb_push_strb.value = 0
    dut.rb_rsv_words.value = 0
    dut.rb_push_data.value = 0
    dut.rb_rel_words.value = 0


async def reset(dut, cycles=3):
    dut.rst_n.value = 0
    for _ in range(cycles):
        await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1


class WriteSide:
    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.model = FifoModel()
        self.pushed = 0
        self.popped = 0
        self.saw_full = False
        self.saw_gated = 0

    def check(self, cycle):
        dut, model = self.dut, self.model
        assert int(dut.wb_ready.value) == (not model.full), f"cycle {cycle}: wb_ready"
        assert int(dut.wb_empty.value) == (len(model) == 0), f"cycle {cycle}: wb_empty"
        head = model.head(cycle)
        assert int(dut.wb_rd_valid.value) == (head is not None), f"cycle {cycle}: wb_rd_valid"
        if head is not None:
            data, strb = head
            assert int(dut.wb_rd_data.value) == data, f"cycle {cycle}: wb data"
            assert int(dut.wb_rd_strb.value) == strb, f"cycle {cycle}: wb strobes"
        self.saw_full |= model.full

    def drive(self, cycle, phase, force_push=False):
        dut, model, rng = self.dut, self.model, self.rng
        p_push, p_pop, p_gate = phase
        pop = model.head(cycle) is not None and rng.random() < p_pop
        push = None
        if not model.full and (force_push or rng.random() < p_push):
            push = (rng.getrandbits(64), rng.getrandbits(8))
        busy = pop or push is not None or model.needs_clock(cycle)
        gate = busy or rng.random() >= p_gate
        self.saw_gated += not gate
        dut.wb_pop.value = int(pop)
        dut.wb_push.value = int(push is not None)
        if push is not None:
            dut.wb_push_data.value, dut.wb_push_strb.value = push
        else:
            dut.wb_push_data.value = rng.getrandbits(64)
        dut.wb_gate_en.value = int(gate)
        model.step(cycle, push=push, pop=pop)
        self.pushed += push is not None
        self.popped += pop


class ReadSide:
    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.model = ReadBufModel()
        self.pieces = []  # [reserved, target, pushed]
        self.pushed = 0
        self.popped = 0
        self.released = 0
        self.saw_zero_free = False
        self.saw_gated = 0

    def reset(self):
        self.model.reset()
        self.pieces = []

    def check(self, cycle):
        dut, model = self.dut, self.model
        assert int(dut.rb_free.value) == model.free, (
            f"cycle {cycle}: rb_free {int(dut.rb_free.value)} != {model.free}")
        assert int(dut.rb_empty.value) == (len(model) == 0), f"cycle {cycle}: rb_empty"
        head = model.head(cycle)
        assert int(dut.rb_rd_valid.value) == (head is not None), f"cycle {cycle}: rb_rd_valid"
        if head is not None:
            data, err = head
            assert int(dut.rb_rd_data.value) == data, f"cycle {cycle}: rb data"
            assert int(dut.rb_rd_err.value) == err, f"cycle {cycle}: rb error flag"
        self.saw_zero_free |= model.free == 0

    def drive(self, cycle, phase, force=False, reserve_ok=True):
        dut, model, rng = self.dut, self.model, self.rng
        p_push, p_pop, p_gate = phase
        pop = model.head(cycle) is not None and rng.random() < p_pop

        # scheduler reserves a piece out of the registered free count
        reserve = 0
        if reserve_ok and len(self.pieces) < 3 and model.free > 0 and (force or rng.random() < 0.3):
            reserve = rng.randint(1, min(model.free, 48))
            self.pieces.append([reserve, rng.randint(0, reserve), 0])

        # read path pushes the oldest piece's words and releases the rest
        push = None
        release = 0
        # a piece reserved in this cycle starts pushing in the next one
        if self.pieces and not (reserve and len(self.pieces) == 1):
            piece = self.pieces[0]
            if piece[2] < piece[1] and (force or rng.random() < p_push):
                push = (rng.getrandbits(64), int(rng.random() < 0.125))
                piece[2] += 1
            if piece[2] == piece[1] and rng.random() < 0.5:
                release = piece[0] - piece[1]
                self.pieces.pop(0)

        busy = pop or push is not None or model.needs_clock(cycle)
        gate = busy or rng.random() >= p_gate
        self.saw_gated += not gate
        dut.rb_pop.value = int(pop)
        dut.rb_rsv_valid.value = int(reserve > 0)
        dut.rb_rsv_words.value = reserve if reserve else rng.randint(0, 255)
        dut.rb_push.value = int(push is not None)
        if push is not None:
            dut.rb_push_data.value, dut.rb_push_err.value = push
        dut.rb_rel_valid.value = int(release > 0)
        dut.rb_rel_words.value = release if release else rng.randint(0, 255)
        dut.rb_gate_en.value = int(gate)
        model.step(cycle, push=push, pop=pop, reserve=reserve, release=release)
        self.pushed += push is not None
        self.popped += pop
        self.released += release


async def run_traffic(dut, wside, rside, rng, cycles, start_cycle=0):
    cycle = start_cycle
    phase = PHASES[0]
    for step in range(cycles):
        if step % 600 == 0:
            phase = PHASES[(step // 600) % len(PHASES)]
        await FallingEdge(dut.clk)
        wside.check(cycle)
        rside.check(cycle)
        wside.drive(cycle, phase)
        rside.drive(cycle, phase)
        cycle += 1
    return cycle


async def drain(dut, wside, rside, cycle):
    """Pop everything, with the clock open; fail if it does not empty in time."""
    for _ in range(4 * DEPTH):
        await FallingEdge(dut.clk)
        wside.check(cycle)
        rside.check(cycle)
        wside.drive(cycle, (0.0, 1.0, 0.0))
        rside.drive(cycle, (1.0, 1.0, 0.0), reserve_ok=False)
        cycle += 1
        if len(wside.model) == 0 and len(rside.model) == 0 and not rside.pieces:
            return cycle
    raise AssertionError("buffers did not drain")


async def watchdog(dut, cycles):
    for _ in range(cycles):
        await RisingEdge(dut.clk)
    raise AssertionError(f"watchdog: test still running after {cycles} cycles")


@cocotb.test()
async def random_traffic(dut):
    """Random traffic with backpressure, reservations, releases and gated clocks."""
    rng = random.Random(0xB0F5)
    Clock(dut.clk, CLK_NS, unit="ns").start()
    cocotb.start_soon(watchdog(dut, WATCHDOG_CYCLES))
    setup(dut)
    await reset(dut)
    wside, rside = WriteSide(dut, rng), ReadSide(dut, rng)
    cycle = await run_traffic(dut, wside, rside, rng, 12000)
    cycle = await drain(dut, wside, rside, cycle)
    await FallingEdge(dut.clk)
    wside.check(cycle)
    rside.check(cycle)
    assert int(dut.rb_free.value) == DEPTH
    dut._log.info("write buffer: %d pushed, %d popped, %d gated cycles",
                  wside.pushed, wside.popped, wside.saw_gated)
    dut._log.info("read buffer: %d pushed, %d popped, %d released, %d gated cycles",
                  rside.pushed, rside.popped, rside.released, rside.saw_gated)
    assert wside.saw_full, "write buffer never reached full"
    assert rside.saw_zero_free, "read buffer never ran out of free space"
    assert wside.saw_gated > 100 and rside.saw_gated > 100, "clock gates hardly closed"
    assert wside.pushed == wside.popped and rside.pushed == rside.popped


@cocotb.test()
async def reset_mid_traffic(dut):
    """Reset under traffic, then a push and a reservation in the first cycle after release."""
    rng = random.Random(0x5E7)
    Clock(dut.clk, CLK_NS, unit="ns").start()
    cocotb.start_soon(watchdog(dut, 8000))
    setup(dut)
    await reset(dut)
    wside, rside = WriteSide(dut, rng), ReadSide(dut, rng)
    cycle = await run_traffic(dut, wside, rside, rng, 700)
    assert len(wside.model) > 0 or len(rside.model) > 0, "no traffic in flight at reset"

    # reset lands in the middle of the traffic
    await FallingEdge(dut.clk)
    setup(dut)
    dut.wb_gate_en.value = 1
    dut.rb_gate_en.value = 1
    dut.rst_n.value = 0
    wside.model.reset()
    rside.reset()
    for _ in range(2):
        await FallingEdge(dut.clk)
    dut.rst_n.value = 1

    # first cycle out of reset carries a push and a reservation
    wside.check(cycle)
    rside.check(cycle)
    wside.drive(cycle, (1.0, 0.0, 0.0), force_push=True)
    rside.drive(cycle, (1.0, 0.0, 0.0), force=True)
    assert len(wside.model) == 1 and rside.model.reserved > 0
    cycle += 1
    cycle = await run_traffic(dut, wside, rside, rng, 1500, start_cycle=cycle)
    await drain(dut, wside, rside, cycle)


@cocotb.test()
async def fill_then_pop_full(dut):
    """Both buffers filled to 128 words with no pop, then popped while full and drained."""
    rng = random.Random(0xF111)
    Clock(dut.clk, CLK_NS, unit="ns").start()
    cocotb.start_soon(watchdog(dut, 4000))
    setup(dut)
    dut.wb_gate_en.value = 1
    dut.rb_gate_en.value = 1
    await reset(dut)
    wside, rside = WriteSide(dut, rng), ReadSide(dut, rng)
    wmodel, rmodel = wside.model, rside.model

    # reserve the whole read buffer, then push one word a cycle on both sides
    cycle = 0
    for step in range(DEPTH + 1):
        await FallingEdge(dut.clk)
        wside.check(cycle)
        rside.check(cycle)
        wpush = (rng.getrandbits(64), rng.getrandbits(8)) if step < DEPTH else None
        rpush = (rng.getrandbits(64), int(rng.random() < 0.125)) if step > 0 else None
        dut.wb_push.value = int(wpush is not None)
        if wpush is not None:
            dut.wb_push_data.value, dut.wb_push_strb.value = wpush
        dut.rb_rsv_valid.value = int(step == 0)
        dut.rb_rsv_words.value = DEPTH if step == 0 else 0
        dut.rb_push.value = int(rpush is not None)
        if rpush is not None:
            dut.rb_push_data.value, dut.rb_push_err.value = rpush
        wmodel.step(cycle, push=wpush)
        rmodel.step(cycle, push=rpush, reserve=DEPTH if step == 0 else 0)
        cycle += 1

    # both full and holding still
    for _ in range(4):
        await FallingEdge(dut.clk)
        setup(dut)
        dut.wb_gate_en.value = 1
        dut.rb_gate_en.value = 1
        wside.check(cycle)
        rside.check(cycle)
        assert int(dut.wb_ready.value) == 0, f"cycle {cycle}: write buffer not full"
        assert int(dut.rb_free.value) == 0 and rmodel.reserved == 0
        assert len(wmodel) == DEPTH and len(rmodel) == DEPTH
        wmodel.step(cycle)
        rmodel.step(cycle)
        cycle += 1

    # pop while full, then drain both with their data checked at every head
    popped = 0
    while len(wmodel) or len(rmodel):
        await FallingEdge(dut.clk)
        wside.check(cycle)
        rside.check(cycle)
        wpop = wmodel.head(cycle) is not None
        rpop = rmodel.head(cycle) is not None
        if popped == 0:
            assert wpop and rpop, "no head shown while full"
        dut.wb_pop.value = int(wpop)
        dut.rb_pop.value = int(rpop)
        wmodel.step(cycle, pop=wpop)
        rmodel.step(cycle, pop=rpop)
        popped += 1
        cycle += 1
        assert popped <= 4 * DEPTH, "buffers did not drain"
    await FallingEdge(dut.clk)
    setup(dut)
    wside.check(cycle)
    rside.check(cycle)
    assert int(dut.wb_ready.value) == 1 and int(dut.rb_free.value) == DEPTH
