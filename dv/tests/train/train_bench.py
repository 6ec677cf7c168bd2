import math
import random
from dataclasses import dataclass

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge
from cocotbext.axi import AxiResp

from env import regmap as rm
from env.checks import Checks
from env.els_env import ElsEnv, WatchdogTimeout, test_seed
from env.mirror import Mirror
from model import psram_phy as pm

MB = 1 << 20
TRAIN_BUDGET = 40_000  # cycles from the START write to DONE, one device at clk/2
TRAIN_LONG_READS_MAX = 261  # 16-byte reads of steps 1 to 4
WINDOW_READS = 32  # 8-byte reads of the window step
KREF_LIMIT = 2048  # references are held to 8 taps, in 1/256 tap
FRAC_RANGE = (-128, 127)
VERIFY_READS_MAX = 9
VERIFY_READ_BYTES = 8  # a ladder probe or the centre read of a verify
TAPS_CK_TOLERANCE = 4  # two window centres of one tap each, doubled
EDGE_TOLERANCE = 2  # the noisy zone outside each window
# A flat noisy zone hides an edge's fraction of a tap, and pass counts add their own noise
CENTRE_TOLERANCE = 1.0
TRAIN_LIMIT = 150_000  # polling gives up here, well past any budget
MEASURE_LIMIT = 20_000  # polling for a window measurement, about 32 reads of at most 121 cycles
WINDOW_ZONE = 8  # codes per zone of the window step, each read twice
WINDOW_CENTRE_LIMIT = 0.25  # taps between a measured centre estimate and the eye centre, on jittered edges
SENSOR_CODE = 512  # the harness sensor reports this code
SET_FIELDS = ("strobe", "deskew", "early", "late", "align", "valid", "kref_e", "kref_l", "ref_ok", "frac", "width")


class TrainingTimeout(WatchdogTimeout):
    """A training did not end within its polling limit."""


def tap_plusarg(default=40.0):
    """Tap size in ps from the +TAP_PS plusarg of the make target."""
    return float(cocotb.plusargs.get("TAP_PS", default))


def strict_eyes(overrides=None):
    """One strict eye per CS, drawn from the run seed, with ``overrides`` (CS -> Eye fields) applied.

    A tap size is passed so that the eye's own random stream, which draws the noisy edges,
    runs exactly as in the eyes the harness draws itself.
    """
    seed = test_seed()
    return [pm.Eye.strict(random.Random(f"eye{cs}:{seed}"), tap_ps=pm.TAP_NOMINAL_PS, **(overrides or {}).get(cs, {}))
            for cs in range(rm.NUM_CS)]


def edge_codes(strobe, frac, width):
    """TRK_CODES.EARLY and LATE of an estimate loaded from a set, with no pending offset."""
    centre = 256 * strobe + frac
    return tuple(min(255, max(0, (edge + 128) >> 8)) for edge in (centre - (width >> 1), centre + (width >> 1)))


def unpack_deskew(low, high):
    packed = (low & 0x3FFF_FFFF) | (high & 0x3FF) << 30
    return [(packed >> (5 * bit)) & 0x1F for bit in range(8)]


@dataclass
class TrainResult:
    cs: int
    cycles: int  # from the TRAIN write to the poll that saw the event
    irq_cycles: int  # from the TRAIN write to irq, or None
    status: dict
    taps_ck: int
    eye: dict
    strobe: int
    valid: int
    deskew: list
    rx_delay: int
    sets: dict  # ratio -> stored set fields
    pattern_reads: list
    drift: int = 0  # drift term R after the training
    before: dict = None  # R, strobe and VALID before it

    @property
    def codes(self):
        return self.strobe, list(self.deskew)


@dataclass
class SwitchResult:
    cs: int
    cycles: int
    status: dict
    strobe: int
    deskew: list
    sets: dict
    pattern_reads: list
    mark: int  # burst index of the channel's PHY at the commit
    drift_before: int
    drift: int
    err: int  # ERR after the commit, with the CS's training events cleared before it
    ratio: int

    @property
    def full_reads(self):
        """Pattern reads longer than those of a verify, which only a full training issues."""
        return [burst for burst in self.pattern_reads if burst["bytes_read"] > VERIFY_READ_BYTES]


def aligned_codes(bench, cs, ck_div):
    """Model codes that centre every DQ at ``ck_div``, and the strobe range that keeps all of them in the eye."""
    eye = bench.eye(cs)
    cycle = bench.cycle
    centres = [eye.centre_code(bit, ck_div, cycle) for bit in range(8)]
    strobe = round((max(centres) + min(centres)) / 2)
    deskew = [round(16 + strobe - centre) for centre in centres]
    positions = eye.centre_errors(strobe, deskew, ck_div, cycle)
    half = eye.half_width(ck_div)
    early = strobe + math.ceil(max(-half - p for p in positions))
    late = strobe + math.floor(min(half - p for p in positions))
    return strobe, deskew, early, late


class TrainBench:
    """Harness, mirror and training helpers for the top-level training tests."""

    def __init__(self, env):
        self.env = env
        self.dut = env.dut
        self.log = env.log
        self.mirror = Mirror(env)
        self.rng = random.Random(f"train:{env.seed}")
        self.bases = {}
        self.before = {}

    @classmethod
    async def create(cls, dut, regions, tap_ps=40.0, eye="strict", watchdog=400_000, **env_args):
        """Start the harness with every eye at a fixed tap size (one value, or one per channel)
        and configure ``regions`` (CS -> :class:`env.els_env.CsConfig` fields, untrained by default).
        """
        env = ElsEnv(dut, seed=test_seed(), eye=eye, **env_args)
        taps = tap_ps if isinstance(tap_ps, (list, tuple)) else [tap_ps] * rm.NUM_CH
        for phy, tap in zip(env.phy, taps):
            phy.set_tap(tap)
        await env.start()
        env.start_watchdog(watchdog)
        await env.load_templates()
        await env.load_pattern()
        bench = cls(env)
        for cs, fields in regions.items():
            await bench.configure(cs, **fields)
        return bench

    @classmethod
    async def trained(cls, dut, regions, **create_args):
        """A bench whose CS in ``regions`` have trained at clk/2 and passed :meth:`expect_done`. Returns the
        bench and the training results by CS."""
        bench = await cls.create(dut, regions, **create_args)
        mask = sum(1 << cs for cs in regions)
        results = await bench.train(mask)
        for cs in regions:
            bench.expect_done(results[cs], ck_div=0)
        return bench, results

    @property
    def cycle(self):
        return self.env.phy[0].cycle

    def eye(self, cs):
        return self.env.device(cs).eye

    # CONFIGURATION
    async def configure(self, cs, tracking=False, limit=TRAIN_LIMIT, **fields):
        """Write every shadow register of ``cs``, the tracker enable and the live codes, then commit with SEND.

        Tracking is off unless asked for, so that no probe moves a code or adds a pattern read.
        Enabling a CS at clk/4 changes its ratio and therefore trains it inside the commit,
        which is why the commit is polled much longer than usual.
        """
        env = self.env
        fields.setdefault("valid", 0)
        cfg = await env.configure_cs(cs, commit=False, **fields)
        await env.write_reg("TRK_CFG", rm.trk_cfg(en=int(tracking)), cs)
        await env.commit(1 << cs, 1 << cs, limit=limit)
        env.cs_cfg[cs] = cfg
        env.phy[cfg.channel].set_cs_max(cfg.local, cfg.cs_max)
        env.phy[cfg.channel].set_cs_hmin(cfg.local, cfg.hmin)
        self.bases[cs] = cfg.base
        return cfg

    async def switch(self, cs, ck_div, limit=TRAIN_LIMIT):
        """Commit a new CK ratio for ``cs`` and collect what the commit did."""
        env = self.env
        cfg = env.cs_cfg[cs]
        phy = env.phy[cfg.channel]
        cfg.ck_div = ck_div
        mark = len(phy.bursts)
        drift_before = await self.drift(cs)
        await env.write_reg("ERR", 1 << (rm.ERR_TRAIN_DONE_LSB + cs) | 1 << (rm.ERR_TRAIN_FAIL_LSB + cs)
                            | 1 << (rm.ERR_VERIFY_FAIL_LSB + cs) | 1 << (rm.ERR_WAKE_ERR_LSB + cs))
        await env.write_reg("CS_CFG", cfg.cfg_word(), cs)
        start = self.cycle
        await env.commit(1 << cs, limit=limit)
        cycles = self.cycle - start
        status = rm.tr_status_fields(await env.read_reg("CS_TR_STATUS", cs))
        strobe, _, deskew = await self.live_codes(cs)
        sets = {ratio: await self.read_set(cs, ratio) for ratio in (0, 1)}
        return SwitchResult(cs, cycles, status, strobe, deskew, sets, phy.pattern_reads(cs, mark), mark,
                            drift_before, await self.drift(cs), await env.read_reg("ERR"), ck_div)

    async def enable_again(self, cs, limit=100_000):
        """Commit EN = 0 and then EN = 1 with the live codes as they are, so the enable verifies them."""
        cfg = self.env.cs_cfg[cs]
        for enable in (0, 1):
            cfg.enable = enable
            await self.env.write_reg("CS_CFG", cfg.cfg_word(), cs)
            await self.env.commit(1 << cs, limit=limit)

    async def live_codes(self, cs):
        env = self.env
        strobe = await env.read_reg("CS_STROBE", cs)
        deskew = unpack_deskew(await env.read_reg("CS_DESKEW_LO", cs), await env.read_reg("CS_DESKEW_HI", cs))
        return strobe & 0xFF, strobe >> rm.STROBE_VALID & 1, deskew

    async def read_set(self, cs, ratio):
        words = [await self.env.read_addr(rm.tset_addr(cs, ratio, word)) for word in range(rm.TSET_WORDS)]
        fields = rm.tset_fields(words)
        fields["words"] = words
        return fields

    async def write_set(self, cs, ratio, **fields):
        for word, value in enumerate(rm.tset_words(**fields)):
            await self.env.write_addr(rm.tset_addr(cs, ratio, word), value)

    # TRAINING
    async def train(self, mask, limit=TRAIN_LIMIT, pending=True):
        """Start training of every CS in ``mask`` with one TRAIN write and poll ERR until each has ended.

        With ``pending`` the START bits must read 1 right after the write.
        """
        await self.arm(mask)
        run = await self.start_training(mask, pending, busy=pending)
        return await self.wait_training(run, limit)

    async def arm(self, mask):
        """Clear the training events of ``mask``, enable them as interrupts, and note the drift term,
        strobe and VALID of each CS, so that the TRAIN write can follow a traffic event closely.
        """
        self.before = {}
        for cs in range(rm.NUM_CS):
            if mask >> cs & 1:
                strobe, valid, _ = await self.live_codes(cs)
                self.before[cs] = dict(drift=await self.drift(cs), strobe=strobe, valid=valid)
        events = mask << rm.ERR_TRAIN_DONE_LSB | mask << rm.ERR_TRAIN_FAIL_LSB
        await self.env.write_reg("ERR", events)
        await self.env.write_reg("IRQ_EN", events)
        # irq follows IRQ_EN through registers, a few cycles after the APB write returns
        for _ in range(8):
            if not int(self.dut.irq.value):
                break
            await ClockCycles(self.dut.clk, 1)
        if int(self.dut.irq.value):
            err, pending = await self.env.read_reg("ERR"), await self.env.read_reg("IRQ")
            raise AssertionError(f"irq high with only the cleared training events {events:#x} enabled, "
                                 f"ERR {err:#x}, IRQ {pending:#x}")

    async def start_training(self, mask, pending=True, busy=True):
        """Write TRAIN and start watching ``irq``, whose rise is a second measure of the training time.

        With ``busy`` the training must show as running right away, which holds when its channel is idle.
        """
        env = self.env
        run = dict(mask=mask, marks=[len(phy.bursts) for phy in env.phy], irq=[], before=self.before)

        async def watch_irq():
            while not int(self.dut.irq.value):
                await RisingEdge(self.dut.clk)
            run["irq"].append(self.cycle)

        run["watcher"] = cocotb.start_soon(watch_irq())
        await env.write_reg("TRAIN", mask << rm.TRAIN_START_LSB)
        run["start"] = self.cycle
        if pending:
            started = (await env.read_reg("TRAIN")) >> rm.TRAIN_START_LSB & mask
            assert started == mask, f"TRAIN.START reads {started:#x} right after a write of {mask:#x}"
        if busy:
            status = await env.read_reg("STATUS")
            assert status >> rm.STATUS_TRAIN_BUSY & 1, f"STATUS {status:#x}: TRAIN_BUSY clear while training runs"
            first = min(cs for cs in range(rm.NUM_CS) if mask >> cs & 1)
            state = rm.tr_status_fields(await env.read_reg("CS_TR_STATUS", first))
            assert state["busy"], f"CS{first}: TR_STATUS {state} while its training runs"
        return run

    async def wait_training(self, run, limit=TRAIN_LIMIT):
        env = self.env
        mask, start, watcher = run["mask"], run["start"], run["watcher"]
        ends = {}
        wanted = [cs for cs in range(rm.NUM_CS) if mask >> cs & 1]
        while len(ends) < len(wanted):
            err = await env.read_reg("ERR")
            now = self.cycle
            for cs in wanted:
                ended = (err >> (rm.ERR_TRAIN_DONE_LSB + cs) | err >> (rm.ERR_TRAIN_FAIL_LSB + cs)) & 1
                if ended and cs not in ends:
                    ends[cs] = now - start
            if now - start > limit:
                if not watcher.done():
                    watcher.cancel()
                missing = [cs for cs in wanted if cs not in ends]
                raise TrainingTimeout(f"training of CS {missing} has not ended after {limit} cycles")
        if not run["irq"]:
            await RisingEdge(self.dut.clk)
        if not watcher.done():
            watcher.cancel()
        assert int(self.dut.irq.value), "irq low although a training event is pending and enabled"
        irq_cycles = run["irq"][0] - start if run["irq"] else None

        left = (await env.read_reg("TRAIN")) >> rm.TRAIN_START_LSB & mask
        assert not left, f"TRAIN.START still reads {left:#x} after every training ended"
        results = {cs: await self.result(cs, ends[cs], irq_cycles, run["marks"][cs >> 1]) for cs in wanted}
        for cs, outcome in results.items():
            outcome.before = run["before"].get(cs)
        return results

    async def result(self, cs, cycles=None, irq_cycles=None, mark=0):
        env = self.env
        status = rm.tr_status_fields(await env.read_reg("CS_TR_STATUS", cs))
        taps_ck = (await env.read_reg("CS_TR_CK", cs)) & rm.TR_CK_MASK
        eye = rm.tr_eye_fields(await env.read_reg("CS_TR_EYE", cs))
        strobe, valid, deskew = await self.live_codes(cs)
        rx_delay = (await env.read_reg(f"CH{cs >> 1}")) & rm.CH_RXDLY_MASK
        sets = {ratio: await self.read_set(cs, ratio) for ratio in (0, 1)}
        reads = env.phy[cs >> 1].pattern_reads(cs, mark)
        return TrainResult(cs, cycles, irq_cycles, status, taps_ck, eye, strobe, valid, deskew, rx_delay,
                           sets, reads, await self.drift(cs))

    async def drift(self, cs):
        return rm.trk_drift(await self.env.read_reg("TRK_OFFSET", cs))

    async def tracker(self, cs):
        """Tracker state of ``cs`` as firmware reads it: TRACKED, references, offset C - S, ACQ and the rate."""
        env = self.env
        codes = await env.read_reg("TRK_CODES", cs)
        state = rm.trk_ref_fields(await env.read_reg("TRK_REF", cs))
        state.update(rm.trk_est_fields(await env.read_reg("TRK_EST", cs)))
        state.update(tracked=codes >> 24 & 1, early=codes & 0xFF, late=codes >> 8 & 0xFF, live=codes >> 16 & 0xFF,
                     rate=rm.trk_rate(await env.read_reg("TRK_LOOP", cs)))
        return state

    async def write_live_codes(self, cs, strobe, deskew):
        """Firmware write of the live codes that makes them VALID only with its last write, so that the
        three registers load as one set of codes."""
        env = self.env
        low, high = rm.deskew_words(deskew)
        await env.write_reg("CS_STROBE", strobe & 0xFF, cs)
        await env.write_reg("CS_DESKEW_LO", low, cs)
        await env.write_reg("CS_DESKEW_HI", high, cs)
        await env.write_reg("CS_STROBE", 1 << rm.STROBE_VALID | strobe & 0xFF, cs)

    async def wait_tracked(self, cs, limit=MEASURE_LIMIT):
        """Poll TRK_CODES until ``cs`` is TRACKED; returns the cycles waited, or None after ``limit``."""
        start = self.cycle
        while self.cycle - start <= limit:
            if (await self.env.read_reg("TRK_CODES", cs)) >> 24 & 1:
                return self.cycle - start
            await ClockCycles(self.dut.clk, 40)
        return None

    async def wait_failed(self, cs, limit=MEASURE_LIMIT):
        """Poll ERR until TRAIN_FAIL of ``cs`` is set; returns the cycles waited, or None after ``limit``."""
        start = self.cycle
        while self.cycle - start <= limit:
            if (await self.env.read_reg("ERR")) >> (rm.ERR_TRAIN_FAIL_LSB + cs) & 1:
                return self.cycle - start
            await ClockCycles(self.dut.clk, 40)
        return None

    def model_centre(self, cs, deskew, ck_div):
        """Strobe code of the centre of the model's common window at these deskew codes."""
        return self.eye(cs).centre_strobe(deskew, ck_div, self.cycle)

    # EXPECTED RESULTS
    def model_dq_window(self, cs, ck_div, bit):
        """First and last passing strobe code of one DQ at deskew 16."""
        low, high = self.eye(cs).window(bit, ck_div, self.cycle)
        return math.ceil(low), math.floor(high)

    def model_final_window(self, cs, ck_div, deskew):
        """Common pass window of the eight DQs at ``deskew``, as real strobe codes."""
        eye = self.eye(cs)
        cycle = self.cycle
        low = max(eye.window(bit, ck_div, cycle, deskew[bit])[0] for bit in range(8))
        high = min(eye.window(bit, ck_div, cycle, deskew[bit])[1] for bit in range(8))
        return low, high

    def model_window(self, cs, ck_div):
        """Common pass window of the eight DQs at deskew 16, as integer strobe codes."""
        eye = self.eye(cs)
        cycle = self.cycle
        low = max(eye.window(bit, ck_div, cycle)[0] for bit in range(8))
        high = min(eye.window(bit, ck_div, cycle)[1] for bit in range(8))
        return math.ceil(low), math.floor(high)

    def expect_done(self, result, ck_div):
        """Check a successful training of one CS against the PHY model and the stored-set rules."""
        cs = result.cs
        status = result.status
        assert status["done"] and not status["fail"] and not status["busy"] and status["reason"] == rm.REASON_NONE, \
            f"CS{cs}: TR_STATUS {status} after training, reason {rm.REASON_NAMES[status['reason']]}"
        assert result.valid, f"CS{cs}: STROBE.VALID is clear after a successful training"
        long_reads = [burst for burst in result.pattern_reads if burst["bytes_read"] > VERIFY_READ_BYTES]
        short_reads = result.pattern_reads[len(long_reads):]
        assert len(long_reads) <= TRAIN_LONG_READS_MAX, \
            f"CS{cs}: {len(long_reads)} 16-byte pattern reads, at most {TRAIN_LONG_READS_MAX} allowed"
        assert len(short_reads) == WINDOW_READS and long_reads == result.pattern_reads[:len(long_reads)], \
            f"CS{cs}: the training did not end with {WINDOW_READS} 8-byte window reads " \
            f"({len(short_reads)} reads after the last 16-byte one)"
        assert all(burst["bytes_read"] >= 16 for burst in result.pattern_reads[:1]), \
            f"CS{cs}: the first training read is not a 16-byte pattern read"

        phy = self.env.phy[cs >> 1]
        assert result.rx_delay == phy.rx_delay, \
            f"CS{cs}: CH{cs >> 1}.RX_DELAY is {result.rx_delay}, the PHY returns words after {phy.rx_delay} cycles"
        taps_ck = 2 * self.eye(cs).beat_taps(0)
        assert abs(result.taps_ck - taps_ck) <= TAPS_CK_TOLERANCE, \
            f"CS{cs}: TR_CK {result.taps_ck}, the model's CK at clk/2 is {taps_ck:.1f} taps"

        early, late = self.model_window(cs, ck_div)
        seen = result.eye
        assert abs(seen["early"] - early) <= EDGE_TOLERANCE and abs(seen["late"] - late) <= EDGE_TOLERANCE, \
            f"CS{cs}: TR_EYE {seen}, the model's common window is {early} to {late}"
        assert abs(seen["centre"] - (seen["early"] + seen["late"]) // 2) <= 1, f"CS{cs}: TR_EYE centre {seen}"
        assert abs(result.strobe - seen["centre"]) <= 1, \
            f"CS{cs}: strobe {result.strobe}, more than the window step's rounding from TR_EYE centre {seen['centre']}"

        stored = result.sets[ck_div]
        assert stored["valid"], f"CS{cs}: the set of ratio {ck_div} is not VALID after training"
        assert (stored["strobe"], stored["deskew"]) == (result.strobe, result.deskew), \
            f"CS{cs}: set of ratio {ck_div} holds {stored['strobe']} {stored['deskew']}, " \
            f"live codes are {result.strobe} {result.deskew}"

        # The window step measures every DQ's edges at the final deskew codes, to within the noisy zone
        early, late = self.model_final_window(cs, ck_div, result.deskew)
        assert abs(stored["early"] - early) <= EDGE_TOLERANCE + 0.5 and abs(stored["late"] - late) <= EDGE_TOLERANCE + 0.5, \
            f"CS{cs}: set edges {stored['early']} and {stored['late']}, the model's common window at the " \
            f"trained deskew codes is {early:.2f} to {late:.2f}"
        assert stored["ref_ok"] == 1, f"CS{cs}: set REF_OK {stored['ref_ok']} after a training"
        assert FRAC_RANGE[0] <= stored["frac"] <= FRAC_RANGE[1], f"CS{cs}: set FRAC {stored['frac']}"
        assert all(-KREF_LIMIT <= stored[key] < KREF_LIMIT for key in ("kref_e", "kref_l")), \
            f"CS{cs}: set references {stored['kref_e']} and {stored['kref_l']}"
        centre = (256 * stored["strobe"] + stored["frac"]) / 256
        width = stored["width"] / 256
        assert abs(centre - (early + late) / 2) <= CENTRE_TOLERANCE and abs(width - (late - early)) <= 2 * EDGE_TOLERANCE, \
            f"CS{cs}: set centre {centre:.2f} and width {width:.2f}, the model's window {early:.2f} to {late:.2f}"
        self.log.info("CS%d window: set centre %.3f width %.3f references %+.3f %+.3f, the model's window %.2f to %.2f",
                      cs, centre, width, stored["kref_e"] / 256, stored["kref_l"] / 256, early, late)
        assert stored["align"] == SENSOR_CODE, f"CS{cs}: set ALIGN {stored['align']}, sensor code {SENSOR_CODE}"

        # A training that replaces VALID codes adds its strobe change to the drift term
        before = result.before
        if before is not None:
            moved = result.strobe - before["strobe"] if before["valid"] else 0
            assert result.drift - before["drift"] == moved, \
                f"CS{cs}: drift term went from {before['drift']} to {result.drift}, the training moved a " \
                f"{'VALID' if before['valid'] else 'not VALID'} strobe from {before['strobe']} to {result.strobe}"
        assert stored["drift"] == result.drift, f"CS{cs}: set DRIFT {stored['drift']}, drift term {result.drift}"

    def expect_fail(self, result, reason):
        cs = result.cs
        status = result.status
        assert status["fail"] and not status["done"] and not status["busy"], f"CS{cs}: TR_STATUS {status}"
        assert status["reason"] == reason, \
            f"CS{cs}: reason {rm.REASON_NAMES[status['reason']]}, expected {rm.REASON_NAMES[reason]}"

    async def expect_centred(self, cs, tolerance=None):
        """One read with the live codes, then every DQ's sample against its eye centre."""
        address = self.bases[cs] + 0x7F00 + self.rng.randrange(64)
        result = await self.env.sys.read(address, 32, arid=cs)
        assert result.resp == AxiResp.OKAY, f"CS{cs}: read after training answered {result.resp}"
        assert result.data == self.mirror.expect(address, 32), f"CS{cs}: read at {address:#x} after training"
        errors = self.env.phy[cs >> 1].check_centred(cs, tolerance)
        self.log.info("CS%d samples against eye centres: %s", cs, " ".join(f"{error:+.2f}" for error in errors))
        return errors

    def expect_in_eye(self, cs, margin=3.0):
        """Every DQ of ``cs`` samples at least ``margin`` taps inside its window with the last live codes."""
        phy = self.env.phy[cs >> 1]
        strobe, deskew, ck_div = phy.live_codes(cs)
        half = self.eye(cs).half_width(ck_div)
        return phy.check_centred(cs, half - margin, (strobe, deskew, ck_div))

    # TRAFFIC
    async def traffic(self, regions, operations=40, max_length=256, xip=True):
        """Random system writes and reads and XIP reads, one CS per operation in each batch, checked
        against the mirror. ``regions`` lists the CS to use.
        """
        env, rng, mirror = self.env, self.rng, self.mirror
        kinds = ("write", "write", "read", "xip") if xip else ("write", "read")
        for _ in range(operations):
            batch = rng.sample(list(regions), rng.randint(1, len(regions)))
            tasks = []
            for cs in batch:
                address = self.bases[cs] + rng.randrange(0x7000)
                length = rng.randint(1, max_length)
                kind = rng.choice(kinds)
                if kind == "write":
                    data = bytes(rng.randrange(256) for _ in range(length))
                    tasks.append((kind, address, data, cocotb.start_soon(env.sys.write(address, data, awid=cs))))
                elif kind == "read":
                    tasks.append((kind, address, length, cocotb.start_soon(env.sys.read(address, length, arid=cs))))
                else:
                    tasks.append((kind, address, length, cocotb.start_soon(env.xip.read(address, length, arid=cs))))
            for kind, address, payload, task in tasks:
                result = await task
                assert result.resp == AxiResp.OKAY, f"{kind} at {address:#x} answered {result.resp}"
                if kind == "write":
                    mirror.write(address, payload)
                else:
                    assert result.data == mirror.expect(address, payload), \
                        f"{kind} of {payload} bytes at {address:#x} returned wrong data"

    def expect_window_reads(self, cs, reads, strobe, deskew, edges=None):
        """The reads of one window measurement: every code of an early zone and then of a late zone read
        twice in a row, 8 bytes each, all with the same flat deskew codes, the zones on either side of
        ``strobe``, and with ``edges`` (TRK_CODES.EARLY and LATE) from EARLY - 4 and LATE - 3. Returns the
        first code of each zone."""
        assert len(reads) == 2 * 2 * WINDOW_ZONE, \
            f"CS{cs}: {len(reads)} pattern reads in the window measurement, expected {4 * WINDOW_ZONE}"
        bus = sum(code << (5 * bit) for bit, code in enumerate(deskew))
        codes = [burst["codes"][0] for burst in reads]
        for index, burst in enumerate(reads):
            assert burst["bytes_read"] == VERIFY_READ_BYTES and burst["codes"][1] == bus, \
                f"CS{cs}: window read {index} at strobe {codes[index]} read {burst['bytes_read']} bytes with " \
                f"deskew {burst['codes'][1]:#x}, expected 8 bytes with the codes {deskew}"
        early, late = codes[0], codes[2 * WINDOW_ZONE]
        expected = [first + step // 2 for first in (early, late) for step in range(2 * WINDOW_ZONE)]
        assert codes == expected, f"CS{cs}: window reads at strobe codes {codes}, expected two zones read twice"
        assert early < strobe < late + WINDOW_ZONE - 1, \
            f"CS{cs}: zones from {early} and {late} do not lie on either side of strobe {strobe}"
        if edges is not None:
            assert (early, late) == (edges[0] - 4, edges[1] - 3), \
                f"CS{cs}: zones from {early} and {late}, the edge estimates {edges} place them at " \
                f"{edges[0] - 4} and {edges[1] - 3}"

        # Measurement time, from the first read's CS# fall to the return of the last read's words
        ratio = reads[0]["ck_div"]
        span = max(reads[-1]["end"], reads[-1]["last_return"] or 0) - reads[0]["start"]
        bound = self.env.cs_cfg[cs].measurement_cycles(ratio)
        self.log.info("CS%d: window measurement at CK_DIV %d took %d cycles from its first read to its last word, "
                      "bound %d", cs, ratio, span, bound)
        assert span <= bound, f"CS{cs}: window measurement at CK_DIV {ratio} took {span} cycles, bound {bound}"
        return early, late

    async def finish(self):
        await self.env.wait_idle()
        checks = Checks()
        checks.run("write log", self.mirror.check_logs)
        checks.run("models", self.env.check_models)
        checks.finish()
