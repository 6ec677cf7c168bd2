import cocotb

from env import regmap as rm
from model import psram_phy as pm
from train_bench import MB, WINDOW_READS, TrainBench

PATTERN_PERIODS = 8  # data periods of a 16-byte pattern read
RETURN_PERIODS = 6  # room the training floor leaves for the last words to return
RX_DELAY = 10  # longest receive delay the PHY model draws
PATTERN_BYTES = 16
WINDOW_BYTES = 8

# CS -> CK ratio and latency count. CS2 runs at clk/4, so its taps per CK still come from clk/2 reads.
SETTINGS = {0: dict(ck_div=0, lat=6), 2: dict(ck_div=1, lat=4)}
BASES = {0: 0 * MB, 2: 2 * MB}
FIRMWARE_CODES = {0: (61, [15, 16, 17, 18, 14, 13, 16, 19]), 2: (118, [17, 17, 16, 15, 16, 18, 14, 16])}
FIRMWARE_SET = dict(strobe=88, deskew=[12, 13, 14, 15, 16, 17, 18, 19], early=70, late=106, align=9, drift=3, valid=1,
                    width=36 * 256)


def period(ck_div):
    return 2 * (1 + ck_div)


def training_floor(lat, ck_div):
    """Smallest CS_MAX under which training reads fit, from the Training section."""
    return (pm.CA_PERIODS + 2 * lat + PATTERN_PERIODS + RETURN_PERIODS) * period(ck_div)


def short_limit(lat, ck_div):
    """A CS_MAX whose longest burst, ``(CS_MAX - 1) / K`` periods, is one period short of a 16-byte read."""
    return (pm.CA_PERIODS + 2 * lat + PATTERN_PERIODS) * period(ck_div)


def data_periods(cs_max, lat, ck_div):
    """D of the CS# limit rule, which a commit needs at 1 or more and TIMEOUT must not exceed."""
    return (cs_max >> (1 + ck_div)) - (rm.CA_PERIODS_MAX + 2 * lat + rm.TAIL_PERIODS)


async def keep_firmware_state(bench, cs, ratio):
    strobe, deskew = FIRMWARE_CODES[cs]
    # Not VALID, so that the write queues no window measurement of its own
    await bench.env.set_codes(cs, strobe, deskew, valid=0)
    await bench.write_set(cs, ratio, **FIRMWARE_SET)
    return dict(codes=await bench.live_codes(cs), sets=[(await bench.read_set(cs, r))["words"] for r in (0, 1)],
                eye=await bench.env.read_reg("CS_TR_EYE", cs))


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def train_cs_floor(dut):
    """CS_MAX between the commit floor and the training floor fails training, and the training floor itself trains."""
    bench = await TrainBench.create(dut, {}, tap_ps=40.0, watchdog=600_000, rx_delay=RX_DELAY)
    env = bench.env

    # BELOW THE TRAINING FLOOR
    # CS0 cuts every read, so taps per CK are never found. CS2 passes the clk/2 reads of step 1
    # and cuts every clk/4 read of the strobe sweep.
    limits = {}
    for cs, setting in SETTINGS.items():
        cs_max = short_limit(**setting)
        room = data_periods(cs_max, **setting)
        assert 1 <= room and cs_max < training_floor(**setting), f"CS{cs}: CS_MAX {cs_max} is not between the floors"
        limits[cs] = cs_max
        await bench.configure(cs, base=BASES[cs], cs_max=cs_max, timeout=room, **setting)
    assert training_floor(SETTINGS[2]["lat"], 0) <= limits[2], "CS2 would also cut its clk/2 reads"
    before = {cs: await keep_firmware_state(bench, cs, SETTINGS[cs]["ck_div"]) for cs in SETTINGS}
    await env.write_reg("ERR", (1 << rm.ERR_ALL_W) - 1)

    results = await bench.train(0b0101)
    err = await env.read_reg("ERR")
    expected = {0: rm.REASON_NO_CK, 2: rm.REASON_NO_WINDOW}
    for cs, outcome in results.items():
        reads = outcome.pattern_reads
        cut = [burst for burst in reads if burst["bytes_read"] < PATTERN_BYTES]
        fast = [burst for burst in reads if burst["ck_div"] == 0]
        dut._log.info("CS%d at CS_MAX %d: %s after %d cycles, %d pattern reads, %d cut, %d at clk/2", cs, limits[cs],
                      rm.REASON_NAMES[outcome.status["reason"]], outcome.cycles, len(reads), len(cut), len(fast))
        assert reads, f"CS{cs}: training at CS_MAX {limits[cs]} sent no pattern read"
        bench.expect_fail(outcome, expected[cs])
        assert err >> (rm.ERR_TRAIN_FAIL_LSB + cs) & 1 and not err >> (rm.ERR_TRAIN_DONE_LSB + cs) & 1, \
            f"ERR {err:#x}: CS{cs} training events after a failed training"
        assert await bench.live_codes(cs) == before[cs]["codes"], f"CS{cs}: live codes changed by a failed training"
        sets = [(await bench.read_set(cs, ratio))["words"] for ratio in (0, 1)]
        assert sets == before[cs]["sets"], f"CS{cs}: a failed training changed a stored set"
        assert await env.read_reg("CS_TR_EYE", cs) == before[cs]["eye"], f"CS{cs}: TR_EYE changed by a failed training"
    assert not err & 3 << rm.ERR_TIMEOUT_LSB, f"ERR {err:#x}: a training read set the traffic TIMEOUT bit"

    # CUT READS
    reads = {cs: outcome.pattern_reads for cs, outcome in results.items()}
    assert all(burst["bytes_read"] < PATTERN_BYTES for burst in reads[0]), "CS0: a 16-byte read fitted under CS_MAX"
    slow = [burst for burst in reads[2] if burst["ck_div"] == 1]
    fast = [burst for burst in reads[2] if burst["ck_div"] == 0]
    assert slow and all(burst["bytes_read"] < PATTERN_BYTES for burst in slow), \
        f"CS2: {len(slow)} reads at clk/4, some of them not cut"
    assert fast and all(burst["bytes_read"] >= PATTERN_BYTES for burst in fast), \
        f"CS2: {len(fast)} reads at clk/2, some of them cut although they fit"

    # AT THE TRAINING FLOOR
    for cs, setting in SETTINGS.items():
        cs_max = training_floor(**setting)
        limits[cs] = cs_max
        await bench.configure(cs, base=BASES[cs], cs_max=cs_max, timeout=data_periods(cs_max, **setting), **setting)
    results = await bench.train(0b0101)
    for cs, outcome in results.items():
        reads = outcome.pattern_reads
        longest = max(burst["low_cycles"] for burst in reads)
        dut._log.info("CS%d at CS_MAX %d: trained in %d cycles with %d pattern reads, longest CS# low %d cycles",
                      cs, limits[cs], outcome.cycles, len(reads), longest)
        bench.expect_done(outcome, SETTINGS[cs]["ck_div"])
        # the window step ends the training with 8-byte reads
        window = len(reads) - WINDOW_READS
        short = [burst for index, burst in enumerate(reads)
                 if burst["bytes_read"] < (PATTERN_BYTES if index < window else WINDOW_BYTES)]
        assert not short, f"CS{cs}: {len(short)} training reads cut at CS_MAX {limits[cs]}, the training floor"
        await bench.expect_centred(cs)
    await bench.traffic(list(SETTINGS), operations=12, max_length=96)
    await bench.finish()
