import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge

from acq_model import HALF, LEAD, CsModel, Settings

CLK_NS = 3
READING_GAP = 40  # cycles between two readings, longer than the loop's update
SETTLE_CYCLES = 12  # cycles after an event before its effect is compared

INPUTS = dict(cfg_en=1, cfg_trk_en=1, cfg_trk_auto=0, cfg_trk_period=0, cfg_trk_starve=256, cfg_trk_min_eye=0,
              cfg_trk_acq_shift=2, pm_block=0, pm_apply=0, pd_en=0, pd_reload=0, pd_last_code=0, pred_valid=0,
              pred_value=0, pred_code=0, ref_grant=0, ref_answer=0, ref_value=0, ld_valid=0, ld_shift=0,
              ld_strobe=0, ld_deskew=0, ld_frac=0, ld_width=0, ld_kref_e=0, ld_kref_l=0, ld_kref_ok=0,
              ld_move=0, ld_align=0, ld_drift_add=0, fw_we=0, fw_strobe=0, fw_deskew=0, fw_valid=0, boundary=0,
              idle_slot=0, res_any=0, probe_take=0, probe_starved=0, probe_issue=0, res_done=0, res_stale=0,
              res_side=0, res_bad=0, res_saturated=0, res_reading=0)
# Per-CS limit fields, driven where the CS block takes them: the largest sleep cap, so that the rate runs on through
# the sleeps of these cases, and the reset starvation time
LIMITS = dict(cfg_trk_sleep_cap=15, cfg_trk_acq_starve=256)


def signed(value, width):
    value = int(value) & ((1 << width) - 1)
    return value - (1 << width) if value >> (width - 1) else value


def unsigned(value, width):
    return value & ((1 << width) - 1)


class Bench:
    def __init__(self, dut, settings):
        self.dut = dut
        self.cfg = settings
        self.model = CsModel(settings)

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, CLK_NS, units="ns").start())
        for name, value in INPUTS.items():
            getattr(dut, name).value = value
        for name, value in LIMITS.items():
            if hasattr(dut, name):
                getattr(dut, name).value = value
        cfg = self.cfg
        dut.cfg_trk_pos_shift.value = cfg.pos_shift
        dut.cfg_trk_rate_shift.value = cfg.rate_shift
        dut.cfg_trk_width_shift.value = cfg.width_shift
        dut.cfg_trk_acq_len.value = cfg.acq_len
        dut.cfg_trk_acq_pos_shift.value = cfg.acq_pos_shift
        dut.cfg_trk_acq_thresh.value = cfg.acq_thresh
        dut.cfg_trk_acq_run.value = cfg.acq_run
        dut.cfg_trk_acq_settle.value = cfg.acq_settle
        dut.rst_n.value = 0
        await ClockCycles(dut.clk, 3)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        await ClockCycles(dut.clk, 2)
        await FallingEdge(dut.clk)

    async def pulse(self, **levels):
        dut = self.dut
        for name, value in levels.items():
            getattr(dut, name).value = value
        await FallingEdge(dut.clk)
        self.model.advance(1)
        for name in levels:
            if name in ("ld_valid", "res_done", "res_any", "boundary", "pm_apply", "ref_grant", "ref_answer",
                        "fw_we"):
                getattr(dut, name).value = 0

    async def wait(self, cycles):
        for _ in range(cycles):
            await FallingEdge(self.dut.clk)
        self.model.advance(cycles)

    async def set_load(self, strobe, frac=0, width=10 * 256, kref=(0, 0), kref_ok=1):
        await self.pulse(ld_valid=1, ld_shift=0, ld_strobe=strobe, ld_frac=unsigned(frac, 9), ld_width=width,
                         ld_kref_e=unsigned(kref[0], 12), ld_kref_l=unsigned(kref[1], 12), ld_kref_ok=kref_ok)
        self.model.set_load(strobe, frac, width, kref[0], kref[1], kref_ok)
        await self.wait(SETTLE_CYCLES)

    async def reading(self, late, x):
        """A probe result; returns a few cycles later, once the loop has worked it in."""
        error = self.model.reading(late, x)
        await self.pulse(res_done=1, res_any=1, res_side=int(late), res_reading=unsigned(x, 13))
        await self.wait(SETTLE_CYCLES)
        return error

    async def error_reading(self, late, error):
        """A reading whose error is ``error`` (1/256 tap) to within the sixteenth of a tap that X resolves."""
        side = 1 if late else 0
        return await self.reading(late, (self.model.edge(late) + self.model.kref[side] + error + 16) >> 5)

    def state(self):
        dut = self.dut
        return dict(strobe=int(dut.cs_strobe.value), offset=signed(dut.cs_offset.value, 16),
                    rate=signed(dut.cs_rate.value, 16), acq=int(dut.cs_acq.value),
                    kref_ok=int(dut.cs_kref_ok.value), kref_e=signed(dut.cs_kref_e.value, 18),
                    kref_l=signed(dut.cs_kref_l.value, 18), drift=signed(dut.cs_drift.value, 9),
                    width=int(dut.cs_width.value), pending=signed(dut.cs_pending.value, 16))

    def expected(self):
        m = self.model
        return dict(strobe=m.strobe, offset=max(-32768, min(32767, m.mix())), rate=m.rate, acq=int(m.acquiring),
                    kref_ok=int(m.kref_ok[0]) | int(m.kref_ok[1]) << 1, kref_e=m.kref[0], kref_l=m.kref[1],
                    drift=m.drift, width=m.width, pending=(m.pend() + 128) >> 8)

    def check(self, where, names=None, slack=None):
        got, want = self.state(), self.expected()
        names = names or list(want)
        slack = slack or {}
        diff = {name: (got[name], want[name]) for name in names if abs(got[name] - want[name]) > slack.get(name, 0)}
        assert not diff, f"{where}: (got, model) {diff}"


def ramp_reading(centre_256, half_width_256, late):
    """An edge reading in eighths of a tap for a centre in 1/256 tap, rounded down."""
    edge = centre_256 + half_width_256 if late else centre_256 - half_width_256
    return edge >> 5


@cocotb.test()
async def window_learns_rate(dut):
    """While acquiring, readings move F by e >> ACQ POS_SHIFT and leave V; the readings in the rate window sum into
    A, and at its end V gains A >> LEN and the acquisition ends."""
    settings = Settings(acq_len=11, acq_pos_shift=1, acq_settle=2, acq_run=0)
    gap = 400
    bench = Bench(dut, settings)
    await bench.start()
    await bench.set_load(100, frac=0, width=10 * 256)
    bench.check("after the load")
    centre = 100 * 256
    # the window opens at the second reading and lasts 2048 cycles, which hold the next five readings
    for index in range(7):
        centre += 77  # 0.3 tap per reading
        await bench.reading(index % 2 == 1, ramp_reading(centre, 5 * 256, index % 2 == 1))
        bench.check(f"reading {index}", ["offset", "rate", "acq", "width"])
        await bench.wait(gap - SETTLE_CYCLES - 1)
    await bench.wait(2048 - 5 * gap)
    bench.model.window_end()
    bench.check("window end", ["rate", "acq"])
    assert bench.model.rate > 0, "the model's window learned no rate"


@cocotb.test()
async def settle_zero_window(dut):
    """With SETTLE = 0 the window opens at the load, and with no readings V is unchanged at its end."""
    settings = Settings(acq_len=4, acq_settle=0, acq_run=0)
    bench = Bench(dut, settings)
    await bench.start()
    await bench.set_load(80)
    await bench.wait(16)
    bench.model.window_end()
    bench.check("window end", ["rate", "acq", "offset"])


@cocotb.test()
async def persistent_error_starts(dut):
    """Outside an acquisition, RUN run values of one sign over THRESH start one. A reading whose run value is under
    THRESH ends a run, here an early error of -0.4 tap, whose mean with the late side's 1.2 taps is 0.4 tap, and
    the late reading after it, whose mean with it is the same."""
    settings = Settings(acq_len=0, acq_settle=0, acq_run=3, acq_thresh=12, rate_shift=31, pos_shift=3)
    bench = Bench(dut, settings)
    await bench.start()
    await bench.set_load(100, width=10 * 256)
    await bench.wait(8)
    bench.model.window_end()
    bench.check("tracking", ["acq", "rate"])
    # the acquisition this run starts lasts long enough to be seen
    dut.cfg_trk_acq_len.value = 12
    settings.acq_len = 12
    offsets = (300, 300, -100, 300, 300, 300)  # 1/256 tap above the edge estimate
    for index, extra in enumerate(offsets):
        late = index % 2 == 1
        x = (bench.model.edge(late) + extra) >> 5
        await bench.reading(late, x)
        bench.check(f"reading {index}", ["acq", "offset", "rate"])
        await bench.wait(READING_GAP)
    assert not bench.model.acquiring
    late = len(offsets) % 2 == 1
    await bench.reading(late, (bench.model.edge(late) + 300) >> 5)
    bench.check("third reading of the run", ["acq", "offset", "rate"])
    assert bench.model.acquiring, "the model did not start an acquisition"


@cocotb.test()
async def moves_follow_rounding(dut):
    """At each update S follows the rounding of Pend + F by one tap, taking it from Pend when Pend holds half a tap;
    a wake applies the whole estimate and a verify move goes into F before it."""
    settings = Settings(acq_settle=15, acq_run=0)
    bench = Bench(dut, settings)
    model = bench.model
    await bench.start()
    dut.pd_en.value = 1
    dut.pred_valid.value = 1
    dut.pred_value.value = 1000
    await bench.set_load(100, frac=192)
    # the load asks for the reference of its alignment code
    await bench.pulse(ref_grant=1)
    await bench.wait(3)
    await bench.pulse(ref_answer=1, ref_value=1000)
    model.pred, model.ref, model.pend_on = 1000, 1000, True
    await bench.wait(4)
    bench.check("reference taken")
    steps = [None, None, 1000 + 700, None, None, None, None, 1000 + 700 - 420, None, None]
    for index, prediction in enumerate(steps):
        if prediction is not None:
            dut.pred_value.value = unsigned(prediction, 16)
            model.pred = prediction
            await bench.wait(3)
        await bench.pulse(boundary=1)
        model.update()
        await bench.wait(4)
        bench.check(f"update {index}")
    # a prediction that pulls against F makes a tap pass from Pend to F
    model.offset = model.offset  # unchanged, stated for the reader
    dut.pred_value.value = unsigned(model.pred + 600, 16)
    model.pred += 600
    await bench.wait(3)
    for index in range(4):
        await bench.pulse(boundary=1)
        model.update()
        await bench.wait(4)
        bench.check(f"late update {index}")
    dut.pred_value.value = unsigned(model.pred + 1500, 16)
    model.pred += 1500
    await bench.wait(3)
    await bench.pulse(pm_apply=1)
    model.apply()
    await bench.wait(SETTLE_CYCLES)
    bench.check("wake")
    await bench.pulse(ld_valid=1, ld_shift=1, ld_move=unsigned(-700, 18))
    model.verify_move(-700)
    await bench.wait(SETTLE_CYCLES)
    bench.check("verify move")
    assert model.moves["pend"] and model.moves["loop"], f"the model made {model.moves}"


@cocotb.test()
async def tap_passes_to_loop(dut):
    """With Pend above half a tap and F below minus half a tap, an update passes a tap from Pend to F and leaves S."""
    settings = Settings(acq_settle=15, acq_run=0)
    bench = Bench(dut, settings)
    model = bench.model
    await bench.start()
    dut.pd_en.value = 1
    dut.pred_valid.value = 1
    dut.pred_value.value = 300
    await bench.set_load(60, frac=-179)
    await bench.pulse(ref_grant=1)
    await bench.wait(3)
    await bench.pulse(ref_answer=1, ref_value=300)
    model.pred, model.ref, model.pend_on = 300, 300, True
    await bench.wait(4)
    dut.pred_value.value = 300 + 154
    model.pred = 300 + 154
    await bench.wait(3)
    bench.check("before the update")
    for index in range(2):
        await bench.pulse(boundary=1)
        model.update()
        await bench.wait(4)
        bench.check(f"update {index}")
    assert model.moves == dict(pend=0, loop=0, passed=1), f"the model made {model.moves}"


@cocotb.test()
async def reading_across_window_end(dut):
    """A reading that arrives while the CS acquires and is worked in around the end of the window takes the
    acquisition's rules, and V takes the window's sum once. The second reading's result is swept across the end."""
    import copy
    settings = Settings(acq_len=8, acq_settle=0, acq_run=0, acq_pos_shift=1)
    window = 1 << settings.acq_len
    bench = Bench(dut, settings)
    model = bench.model
    await bench.start()
    for result_at in range(window - 8, window + 2):
        # a firmware write clears V, so F moves only by the readings
        await bench.pulse(fw_we=1, fw_strobe=100, fw_valid=1)
        model.fw_write(100)
        # the load is sampled at the first clock edge of this pulse, which counts as edge 0
        await bench.pulse(ld_valid=1, ld_shift=0, ld_strobe=100, ld_frac=0, ld_width=10 * 256, ld_kref_e=0,
                          ld_kref_l=0, ld_kref_ok=1)
        model.set_load(100, 0, 10 * 256, 0, 0, 1)
        await bench.wait(30)
        model.reading(False, (model.edge(False) + 32) >> 5)
        await bench.pulse(res_done=1, res_any=1, res_side=0, res_reading=unsigned((model.edge(False) + 32) >> 5, 13))
        await bench.wait(result_at - 31)
        # the result is sampled at edge result_at + 1
        x = (model.edge(True) + 40) >> 5
        inside = copy.deepcopy(model)
        inside.reading(True, x)
        inside.window_end()
        outside = copy.deepcopy(model)
        outside.window = False
        outside.reading(True, x)
        outside.window_end()
        await bench.pulse(res_done=1, res_any=1, res_side=1, res_reading=unsigned(x, 13))
        await bench.wait(window + 20)
        rate = signed(dut.cs_rate.value, 16)
        assert int(dut.cs_acq.value) == 0, f"result at {result_at}: still acquiring"
        assert rate in (inside.rate, outside.rate), \
            f"result at {result_at}: V {rate}, model {inside.rate} or {outside.rate}"
        await bench.wait(2 * window)
        assert signed(dut.cs_rate.value, 16) == rate, \
            f"result at {result_at}: V moved from {rate} to {signed(dut.cs_rate.value, 16)} after the window"


@cocotb.test()
async def write_holds_acquisition(dut):
    """A firmware write starts an acquisition that waits, with TRK_EST.ACQ at 1, until a load makes the CS
    tracked again, also when SETTLE = 0 opens the window at once; the load's own acquisition then ends after 2^LEN
    cycles."""
    settings = Settings(acq_len=4, acq_settle=0, acq_run=0)
    bench = Bench(dut, settings)
    await bench.start()
    await bench.set_load(90)
    await bench.wait(40)
    bench.model.window_end()
    bench.check("after the load's window", ["acq", "rate"])
    await bench.pulse(fw_we=1, fw_strobe=77, fw_valid=1)
    bench.model.fw_write(77)
    await bench.wait(200)
    bench.check("long after the write", ["acq", "rate", "strobe", "kref_ok"])
    await bench.set_load(80)
    bench.check("after the next load", ["acq", "strobe"])
    await bench.wait(40)
    bench.model.window_end()
    bench.check("after its window", ["acq", "rate"])


@cocotb.test()
async def run_longer_than_lowered_run(dut):
    """A run that is already longer than RUN, after RUN was lowered, starts an acquisition at its next reading over
    THRESH."""
    settings = Settings(acq_len=0, acq_settle=0, acq_run=8, acq_thresh=12, rate_shift=31, pos_shift=3)
    bench = Bench(dut, settings)
    await bench.start()
    await bench.set_load(100, width=10 * 256)
    await bench.wait(8)
    bench.model.window_end()
    dut.cfg_trk_acq_len.value = 12
    settings.acq_len = 12
    for index in range(5):
        late = index % 2 == 1
        await bench.reading(late, (bench.model.edge(late) + 300) >> 5)
        await bench.wait(READING_GAP)
        bench.check(f"reading {index}", ["acq", "offset"])
    assert bench.model.run == 5 and not bench.model.acquiring
    dut.cfg_trk_acq_run.value = 3
    settings.acq_run = 3
    await bench.reading(True, (bench.model.edge(True) + 300) >> 5)
    bench.check("reading after RUN was lowered", ["acq", "offset", "rate"])
    assert bench.model.acquiring, "the model did not start an acquisition"


@cocotb.test()
async def verify_move_during_reading(dut):
    """A verify move that comes while a reading is worked in either drops the reading whole or lets it finish,
    here a reading that completes a persistent-error run: its F, W and run steps and the acquisition it starts go
    together. The move is swept over the cycles after the result."""
    import copy
    settings = Settings(acq_len=12, acq_settle=0, acq_run=2, acq_thresh=12, rate_shift=31, pos_shift=3)
    bench = Bench(dut, settings)
    model = bench.model
    await bench.start()
    for move_after in range(0, 8):
        # with LEN 0 the load's acquisition ends at once, then LEN goes back up for the run's one
        dut.cfg_trk_acq_len.value = 0
        await bench.pulse(fw_we=1, fw_strobe=100, fw_valid=1)
        model.fw_write(100)
        await bench.set_load(100, width=10 * 256)
        model.window_end()
        dut.cfg_trk_acq_len.value = settings.acq_len
        await bench.reading(False, (model.edge(False) + 300) >> 5)
        await bench.wait(READING_GAP)
        bench.check(f"move {move_after} cycles after the result, first reading", ["acq", "offset", "width"])
        x = (model.edge(True) + 300) >> 5
        dropped = copy.deepcopy(model)
        dropped.verify_move(0)
        model.reading(True, x)
        model.verify_move(0)
        assert model.acquiring, "the model's run did not start an acquisition"
        await bench.pulse(res_done=1, res_any=1, res_side=1, res_reading=unsigned(x, 13))
        if move_after:
            await bench.wait(move_after)
        await bench.pulse(ld_valid=1, ld_shift=1, ld_move=0)
        await bench.wait(SETTLE_CYCLES)
        got = bench.state()
        names = ["acq", "offset", "width", "strobe", "rate"]
        whole = {name: bench.expected()[name] for name in names}
        bench.model = dropped
        none = {name: bench.expected()[name] for name in names}
        bench.model = model
        seen = {name: got[name] for name in names}
        assert seen in (whole, none), f"move {move_after} cycles after the result: {seen}, model {whole} or {none}"
        if seen == none:
            bench.model = model = dropped


@cocotb.test()
async def write_during_acquisition(dut):
    """A firmware write in the middle of an acquisition clears V, F and both references and starts the acquisition
    again. The next load takes the references it brings, and its readings update the loop at once."""
    settings = Settings(acq_len=12, acq_settle=2, acq_run=0)
    bench = Bench(dut, settings)
    model = bench.model
    await bench.start()
    await bench.set_load(100, frac=60, width=10 * 256)
    for index in range(3):
        late = index % 2 == 1
        await bench.reading(late, (model.edge(late) + 90) >> 5)
        await bench.wait(READING_GAP)
    assert model.window, "the model's window did not open"
    bench.check("window open", ["acq", "offset", "width"])
    await bench.pulse(fw_we=1, fw_strobe=120, fw_valid=1)
    model.fw_write(120)
    await bench.wait(SETTLE_CYCLES)
    bench.check("after the write", ["acq", "offset", "rate", "strobe", "kref_ok", "kref_e", "kref_l"])
    await bench.set_load(110, frac=-30, width=9 * 256, kref=(-40, 55))
    bench.check("after the load", ["acq", "offset", "strobe", "kref_ok", "kref_e", "kref_l", "width"])
    for index in range(4):
        late = index % 2 == 1
        await bench.reading(late, (model.edge(late) + 40 + 7 * index) >> 5)
    bench.check("readings after the load", ["offset", "kref_ok", "kref_e", "kref_l", "width"])


@cocotb.test()
async def sleep_across_window_end(dut):
    """The window's cycles count while the CS is held asleep, and V takes A at its end there."""
    settings = Settings(acq_len=9, acq_settle=0, acq_run=0)
    bench = Bench(dut, settings)
    model = bench.model
    await bench.start()
    await bench.set_load(100, width=10 * 256)
    await bench.reading(False, (model.edge(False) + 64) >> 5)
    dut.pm_block.value = 1
    await bench.wait((1 << settings.acq_len) + 20)
    model.window_end()
    bench.check("window end while asleep", ["acq", "rate"])
    assert model.rate != 0, "the model learned no rate"
    dut.pm_block.value = 0




@cocotb.test()
async def window_and_width_held(dut):
    """In a window of 256 cycles a late reading 4 taps early takes W below 0 and V below -1024, and both are held
    there."""
    settings = Settings(width_shift=0, acq_len=8, acq_pos_shift=1, acq_settle=0, acq_run=0)
    bench = Bench(dut, settings)
    model = bench.model
    await bench.start()
    await bench.set_load(100, width=1 * 256)
    bench.check("after the load")
    await bench.error_reading(True, -4 * 256)
    bench.check("reading 4 taps early", ["offset", "width", "acq"])
    assert model.width == 0, f"the model's W {model.width}"
    await bench.wait((1 << settings.acq_len) + 20)
    model.window_end()
    bench.check("window end", ["rate", "acq", "width"])
    assert model.rate == -1024, f"the model's V {model.rate}"


THRESH_12 = 12 << 4  # 0.75 tap in 1/256 tap


def run_settings(**fields):
    """Small position, rate and width gains, so that the errors of the readings leave the estimate nearly still."""
    for name, value in (("pos_shift", 8), ("rate_shift", 31), ("width_shift", 15), ("acq_len", 0),
                        ("acq_settle", 0), ("acq_run", 2), ("acq_thresh", 12)):
        fields.setdefault(name, value)
    return Settings(**fields)


async def tracking_bench(dut, settings):
    """A load with both references whose acquisition ends at once, then LEN 12 for the acquisitions to come."""
    bench = Bench(dut, settings)
    await bench.start()
    await bench.set_load(100, width=10 * 256, kref=(-100, 90))
    await bench.wait(8)
    bench.model.window_end()
    bench.check("tracking", ["acq", "rate"])
    dut.cfg_trk_acq_len.value = 12
    settings.acq_len = 12
    return bench


@cocotb.test()
async def mean_of_sides(dut):
    """The run takes the mean of a reading's error and the other side's latest one. Late errors of 0.625 tap and
    early errors of 1.125 taps, half a tap apart, give 0.875 tap over THRESH (0.75 tap). The first late reading,
    with no early error yet, is under THRESH, and the second mean over it starts an acquisition on a late reading
    whose own error is under THRESH."""
    settings = run_settings()
    bench = await tracking_bench(dut, settings)
    model = bench.model
    for index, error in enumerate((160, 288, 160)):
        late = index % 2 == 0
        await bench.error_reading(late, error)
        bench.check(f"reading {index}", ["acq"])
        await bench.wait(READING_GAP)
    assert [mean > THRESH_12 for _, _, mean in model.run_values] == [False, True, True], model.run_values
    assert model.acquiring, "the model did not start an acquisition"


@cocotb.test()
async def mean_decides(dut):
    """With only the early errors over THRESH, the mean decides: early errors of one tap and late errors of none
    give 0.5 tap and start nothing, then early errors of 1.5 taps and late errors of a quarter tap give 0.875 tap
    and start an acquisition."""
    settings = run_settings()
    bench = await tracking_bench(dut, settings)
    model = bench.model
    for index in range(6):
        late = index % 2 == 1
        await bench.error_reading(late, 0 if late else 256)
        bench.check(f"reading {index} of one tap against none", ["acq"])
        await bench.wait(READING_GAP)
    assert not model.acquiring
    for index in range(4):
        late = index % 2 == 0
        await bench.error_reading(late, 64 if late else 384)
        bench.check(f"reading {index} of 1.5 taps against a quarter", ["acq"])
        await bench.wait(READING_GAP)
    assert model.acquiring, "the model did not start an acquisition"
    assert all(error <= THRESH_12 for late, error, _ in model.run_values if late), model.run_values


@cocotb.test()
async def mean_without_other_side(dut):
    """Until the other side has an error since the last load, the run value is the reading's own error: two early
    readings of one tap start an acquisition. Before the load the late side had errors of -2 taps, which the load
    drops."""
    settings = run_settings(acq_run=0)
    bench = await tracking_bench(dut, settings)
    model = bench.model
    await bench.error_reading(True, -512)
    await bench.wait(READING_GAP)
    dut.cfg_trk_acq_len.value = 0
    settings.acq_len = 0
    await bench.set_load(100, width=10 * 256, kref=(-100, 90))
    await bench.wait(8)
    model.window_end()
    dut.cfg_trk_acq_len.value = 12
    settings.acq_len = 12
    dut.cfg_trk_acq_run.value = 2
    settings.acq_run = 2
    for index in range(2):
        await bench.error_reading(False, 256)
        bench.check(f"early reading {index}", ["acq"])
        await bench.wait(READING_GAP)
    assert model.acquiring, "the model did not start an acquisition"


# While V is not 0 the bench places F a few cycles' V apart from the tracker, so an error and the V step taken from
# it may differ by one unit, and the sum A of a window by one unit per reading
RATE_SLACK = dict(rate=4)


async def reversal_case(dut, sign):
    """V learned at RATE_SHIFT 12 from two readings of +1 tap, then a persistent error of ``sign`` taps."""
    settings = run_settings(rate_shift=12, acq_run=0)
    bench = await tracking_bench(dut, settings)
    model = bench.model
    for late in (False, True):
        await bench.error_reading(late, 256)
        await bench.wait(READING_GAP)
    bench.check("V learned", ["rate", "acq"], RATE_SLACK)
    held = model.rate
    assert held >= 480, f"the model learned V {held}"
    dut.cfg_trk_rate_shift.value = 31
    settings.rate_shift = 31
    dut.cfg_trk_acq_len.value = 10
    settings.acq_len = 10
    dut.cfg_trk_acq_run.value = 2
    settings.acq_run = 2
    for index in range(3):
        late = index % 2 == 1
        await bench.error_reading(late, sign * 256)
        bench.check(f"run reading {index}", ["rate", "acq"], RATE_SLACK)
        await bench.wait(READING_GAP)
    assert model.acquiring, "the model did not start an acquisition"
    for index in range(2):
        late = index % 2 == 0
        await bench.error_reading(late, sign * 64)
        bench.check(f"acquisition reading {index}", ["rate", "acq"], RATE_SLACK)
        if sign < 0:
            assert signed(dut.cs_rate.value, 16) == 0, f"V {signed(dut.cs_rate.value, 16)} after a reversal started"
        await bench.wait(READING_GAP)
    await bench.wait((1 << settings.acq_len) - 2 * (READING_GAP + SETTLE_CYCLES + 1) + 20)
    model.window_end()
    bench.check("window end", ["rate", "acq"], RATE_SLACK)
    return held, model


@cocotb.test()
async def reversal_clears_rate(dut):
    """A persistent error against the sign of V clears V as its acquisition starts, and the window's end then gives
    V = A >> LEN."""
    held, model = await reversal_case(dut, -1)
    assert model.rate == model.acc >> 10 < 0, f"V {model.rate} after the window, A {model.acc}, V {held} before"


@cocotb.test()
async def same_sign_keeps_rate(dut):
    """A persistent error with the sign of V keeps V through its acquisition, and the window's end gives
    V + A >> LEN."""
    held, model = await reversal_case(dut, 1)
    assert model.rate == min(1024, held + (model.acc >> 10)) > held, \
        f"V {model.rate} after the window, A {model.acc}, V {held} before"


@cocotb.test()
async def mean_through_verify_move(dut):
    """A verify move is neither a load nor a write, so the late side's error of -2 taps from before it stays the
    other side's latest error. Early errors of one tap then give run values of -0.5 tap and start nothing."""
    settings = run_settings()
    bench = await tracking_bench(dut, settings)
    model = bench.model
    await bench.error_reading(True, -512)
    await bench.wait(READING_GAP)
    assert not model.acquiring
    await bench.pulse(ld_valid=1, ld_shift=1, ld_move=unsigned(300, 18))
    model.verify_move(300)
    await bench.wait(SETTLE_CYCLES)
    bench.check("verify move", ["strobe", "offset", "acq"])
    for index in range(3):
        await bench.error_reading(False, 256)
        bench.check(f"early reading {index}", ["acq"])
        await bench.wait(READING_GAP)
    assert not model.acquiring and all(-THRESH_12 < mean < 0 for _, _, mean in model.run_values[1:]), model.run_values


async def fresh_load(bench, kref):
    """A load whose acquisition ends at once, so that neither side has an error and the next m is the reading's own."""
    dut, settings = bench.dut, bench.cfg
    dut.cfg_trk_acq_len.value = 0
    settings.acq_len = 0
    await bench.set_load(100, width=10 * 256, kref=kref)
    await bench.wait(8)
    bench.model.window_end()
    bench.check("load", ["acq", "rate"])
    dut.cfg_trk_acq_len.value = 12
    settings.acq_len = 12


async def exact_reading(bench, late, error):
    """A reading whose error is exactly ``error``, which the references of the load must allow."""
    model = bench.model
    x, rest = divmod(model.edge(late) + model.kref[int(late)] + error, 32)
    assert rest == 0, f"no reading gives an error of {error}, the edge and reference leave {rest}"
    got = await bench.reading(late, x)
    assert got == error, f"the model took an error of {got}, not {error}"


@cocotb.test()
async def mean_at_threshold(dut):
    """A run value of exactly THRESH is not over it, and m rounds towards minus infinity. With RUN 1 one reading over
    THRESH starts an acquisition. References of 0 and -1/256 tap allow an early error of 0 and a late one of
    385/256 tap, whose m is 192/256 (0.75 tap), then after a new load an early error of exactly -0.75 tap, and last
    an early error of about -1 tap, which does start one."""
    settings = run_settings(acq_run=1)
    bench = Bench(dut, settings)
    await bench.start()
    model = bench.model
    kref = (0, -1)

    await fresh_load(bench, kref)
    for late, error in ((False, 0), (True, 2 * THRESH_12 + 1)):
        await exact_reading(bench, late, error)
        bench.check(f"{'late' if late else 'early'} error {error}", ["acq"])
        await bench.wait(READING_GAP)
    assert model.run_values[-1][2] == THRESH_12 and not model.acquiring, model.run_values

    # a negative error also steps V by -1, so it comes after the readings that need F exactly 0
    await fresh_load(bench, kref)
    await exact_reading(bench, False, -THRESH_12)
    bench.check("early error -THRESH", ["acq"])
    assert model.run_values[-1][2] == -THRESH_12 and not model.acquiring, model.run_values
    await bench.wait(READING_GAP)

    await fresh_load(bench, kref)
    await bench.error_reading(False, -256)
    bench.check("early error of about -1 tap", ["acq"])
    assert model.run_values[-1][2] < -THRESH_12 and model.acquiring, model.run_values


@cocotb.test()
async def lead_in_window(dut):
    """Once A reaches a tap in the open window, S follows X + 3/16 tap in the sign of A, and the lead stays while
    |A| falls back under a tap. An X of 0.35 tap then moves S up, and an X of -0.6 tap leaves it. The lead ends
    with the window, after which an X of -0.6 tap moves S down."""
    settings = Settings(acq_len=11, acq_pos_shift=0, acq_settle=1, acq_run=0)
    window = 1 << settings.acq_len
    bench = Bench(dut, settings)
    model = bench.model
    await bench.start()
    await bench.set_load(100, frac=0)

    async def update(where, slack=None):
        await bench.pulse(boundary=1)
        model.update()
        await bench.wait(4)
        bench.check(where, ["strobe", "offset", "acq"], slack)

    # the first reading opens the window, the next three bring A to 1.35 taps
    for index in range(4):
        await bench.error_reading(index % 2 == 1, 115)
        bench.check(f"reading {index}", ["strobe", "offset", "acq"])
        if index == 1:
            await update("update after two readings")
    assert model.acc >= 1 << 20 and model.lead == LEAD, f"the model's A is {model.acc}, lead {model.lead}"
    await update("update with the lead")
    await bench.error_reading(False, 141)
    assert HALF - LEAD <= model.mix() < HALF, f"X is {model.mix()}"
    strobe = model.strobe
    await update("move made by the lead")
    assert model.strobe == strobe + 1, "the model made no move"
    assert -HALF - LEAD <= model.mix() < -HALF, f"X is {model.mix()}"
    await update("move held back by the lead")
    assert model.strobe == strobe + 1, "the model moved S"

    # two readings bring A back near 0 and X to -0.625 tap, whole taps apart
    await bench.error_reading(True, -243)
    target = -160 - model.mix()
    await bench.error_reading(False, target + 256 * round((-243 - target) / 256))
    for index in range(3):
        await update(f"update {index} after A fell back")
    assert model.lead == LEAD and abs(model.acc) < 1 << 20, f"the model's A is {model.acc}, lead {model.lead}"
    assert -HALF - LEAD <= model.mix() < -HALF, f"X is {model.mix()}"

    # the small V of the window's end runs into F from a cycle the model does not know to the cycle
    await bench.wait(window)
    model.window_end()
    bench.check("window end", ["rate", "acq"])
    strobe = model.strobe
    await update("update after the window", {"offset": 4})
    assert model.lead == 0 and model.strobe == strobe - 1, "the model kept S"
# A failing case ends the run where a checker stops it, so this one stays last
@cocotb.test()
async def width_held_at_top(dut):
    """With W at 254 taps a late reading 4 taps late takes W past the top of its register, and W is held there,
    at 255 and 255/256 taps."""
    settings = Settings(width_shift=0, acq_len=8, acq_pos_shift=1, acq_settle=0, acq_run=0)
    bench = Bench(dut, settings)
    await bench.start()
    await bench.set_load(100, width=254 * 256)
    bench.check("after the load")
    await bench.error_reading(True, 4 * 256)
    width = int(dut.cs_width.value)
    assert width == 256 * 256 - 1, f"W {width / 256:.3f} taps after a step to 258 taps, held to 255 255/256 expected"
