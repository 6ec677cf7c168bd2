import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from env import regmap as rm
from env.els_env import pause_generator
from model import tlm
from pwr_bench import ALL_HYBRID, PS_ASLEEP, PWR_ACK, REGIONS, PwrBench, keep_busy

ALL_CS = 0xF
TRAINING_PERIODS = 8  # a training read carries 16 bytes, a verify or probe read 8

# A probe's CS# falls at most 6 + max(HMIN, 1) cycles after the first rising edge of clk that
# sees pwr_req high, with HMIN of the CS that ended the burst before the probe
PROBE_SLACK = 6


def reads_cover(bursts, cs, address):
    """Some device read among ``bursts`` returned the byte at system ``address`` of ``cs``."""
    offset = address - REGIONS[cs]
    return any(b["kind"] == "read" and 2 * b["word_addr"] <= offset < 2 * b["word_addr"] + b["bytes_read"]
               for b in bursts)


async def wait_handshake(dut, valid, ready):
    while True:
        await RisingEdge(dut.clk)
        if str(getattr(dut, valid).value) == "1" and str(getattr(dut, ready).value) == "1":
            return


async def asleep_status(bench):
    status = await bench.power_status()
    expected = sum(PS_ASLEEP << 2 * cs for cs in REGIONS) | 1 << PWR_ACK
    assert status == expected, f"PWR_STATUS {status:#x} while asleep, expected {expected:#x}"


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def entry_exit_under_traffic(dut):
    """Two sleep cycles in hybrid sleep with random traffic from both ports held at the closed ports."""
    bench = PwrBench(dut, seed=61)
    await bench.start(watchdog=1_500_000)
    await bench.set_modes(ALL_HYBRID)
    env = bench.env
    stop = []
    task = cocotb.start_soon(keep_busy(bench, 61, stop))

    for round_index in range(2):
        await ClockCycles(dut.clk, 1500)
        request = bench.watch.cycle()
        entered = await bench.enter()
        await ClockCycles(dut.clk, 2)
        reads, writes = bench.sb.outstanding()
        assert not reads and not writes, f"pwr_ack rose with {reads} reads and {writes} writes outstanding"
        # the watch samples at a rising edge, and the PHY numbers the cycle after it one higher
        rose = bench.watch.first("req_rise", after=request) + 1
        probes = [b for cs in REGIONS for b in bench.bursts(cs, "pattern", request)
                  if b["start"] > rose + PROBE_SLACK + bench.hold_before(b)]
        assert not probes, (f"{len(probes)} pattern reads started after pwr_req rose, the first on CS{probes[0]['cs']} "
                            f"{probes[0]['start'] - rose} cycles after it, with {probes[0]['data_periods']} data periods")
        await asleep_status(bench)
        for cs in REGIONS:
            assert env.device(cs).state == "hs", f"CS{cs} is {env.device(cs).state} with pwr_ack high"
        await ClockCycles(dut.clk, 3000)
        waiting = [name for name in ("sys_awvalid", "sys_arvalid", "xip_arvalid") if str(getattr(dut, name).value) == "1"]
        assert waiting, "no request was waiting at the closed ports, so the closure was not exercised"
        release = bench.watch.cycle()
        left = await bench.leave()
        await bench.check_wake_clean(ALL_CS)
        bench.check(f"round {round_index}")
        bench.log.info("pwr_entry: round %d, entry %d cycles, exit %d cycles, requests waiting on %s",
                       round_index, entered - request, left - release, ", ".join(waiting))
    stop.append(True)
    await task
    await bench.finish()


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def partial_write_at_request(dut):
    """DR-05: pwr_req rises with 3 of 8 W beats in. The write completes, then pwr_ack rises."""
    bench = PwrBench(dut, seed=62)
    await bench.start(watchdog=800_000)
    await bench.set_modes(ALL_HYBRID)

    address = REGIONS[1] + 0x340
    finish = await bench.partial_write(address, beats=8, sent=3, awid=2)
    bench.request(1)
    await ClockCycles(dut.clk, 300)
    assert str(dut.pwr_ack.value) == "0", "pwr_ack rose while a write still owed W beats"
    assert str(dut.sys_awready.value) == "0", "AWREADY still high 300 cycles after pwr_req rose"
    assert str(dut.sys_arready.value) == "1", "ARREADY fell while an accepted write still owed W beats"
    resp = await finish()
    assert resp == tlm.RESP_OKAY, f"partial write answered {tlm.RESP_NAMES[resp]}"
    entered = await bench.wait_ack(1)
    assert bench.watch.b_cycles[-1] < entered, "pwr_ack rose before the partial write's B"

    await ClockCycles(dut.clk, 2000)
    await bench.leave()
    await bench.check_wake_clean(ALL_CS)
    await bench.wait(bench.read(address, 64, arid=2), bench.fetch(address, 64, arid=3))
    await bench.finish()


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def request_after_prefetching_hit(dut):
    """DR-05: pwr_req in the cycle after an XIP hit that starts a prefetch, with every device in deep power-down."""
    bench = PwrBench(dut, seed=63)
    await bench.start(watchdog=800_000)
    await bench.set_modes(0)
    env = bench.env

    line = REGIONS[0] + 0x1000
    await bench.wait(bench.fetch(line, 64, arid=1))
    await bench.drain()
    assert reads_cover(bench.bursts(0), 0, line + 64), f"the miss at {line:#x} prefetched nothing"

    mark = len(env.phy[0].bursts)
    trigger = cocotb.start_soon(wait_handshake(dut, "xip_arvalid", "xip_arready"))
    event = bench.fetch(line + 64, 64, arid=2)
    await trigger
    bench.request(1)
    entered = await bench.wait_ack(1)
    [result] = await bench.wait(event)
    assert int(result.resp) == tlm.RESP_OKAY, f"the hit was answered {result.resp}"
    later = [burst for burst in env.phy[0].bursts[mark:] if burst["cs"] == 0]
    assert not reads_cover(later, 0, line + 64), "the second line was read again, not hit"
    prefetched = reads_cover(later, 0, line + 128)

    await ClockCycles(dut.clk, 3000)
    await bench.leave()
    await bench.check_wake_clean(ALL_CS)
    bench.check("after the wake")
    bench.log.info("pwr_entry: prefetch of the third line %s before pwr_ack rose at cycle %d",
                   "ran" if prefetched else "was dropped", entered)
    await bench.wait(bench.fetch(line + 128, 64, arid=3))
    await bench.finish()


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def hybrid_keeps_deep_loses(dut):
    """CS0 and CS2 in hybrid sleep keep their data, CS1 and CS3 in deep power-down lose it."""
    bench = PwrBench(dut, seed=64)
    await bench.start(watchdog=800_000)
    await bench.set_modes(0b0101)
    env = bench.env

    written = {}
    for cs, base in REGIONS.items():
        written[cs] = bench.data(256)
        await bench.wait(bench.write(base + 0x800, written[cs], awid=cs))
    await bench.drain()

    await bench.enter()
    states = {cs: env.device(cs).state for cs in REGIONS}
    assert states == {0: "hs", 1: "dpd", 2: "hs", 3: "dpd"}, f"device states while asleep {states}"
    await ClockCycles(dut.clk, 2000)
    await bench.leave()
    await bench.check_wake_clean(ALL_CS)
    assert bench.model.lost == [False, True, False, True], f"the model marks {bench.model.lost} as lost"

    # the model checks the hybrid-sleep CS exactly and leaves the lost bytes unchecked
    for cs, base in REGIONS.items():
        [result] = await bench.wait(bench.read(base + 0x800, 256, arid=cs))
        assert int(result.resp) == tlm.RESP_OKAY, f"CS{cs} read after the wake answered {result.resp}"
        if cs in (1, 3):
            assert result.data != written[cs], f"CS{cs} returned its data from before deep power-down"
    await bench.wait(*(bench.fetch(base + 0x800, 64, arid=cs) for cs, base in REGIONS.items()))

    for cs in (1, 3):
        await bench.wait(bench.write(REGIONS[cs] + 0x840, bench.data(100), awid=cs))
        await bench.wait(bench.read(REGIONS[cs] + 0x800, 256, arid=cs))
    await bench.finish()


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def request_withdrawn_and_raised_again(dut):
    """pwr_req falls before pwr_ack rises, then rises again while the exit runs."""
    bench = PwrBench(dut, seed=65)
    await bench.start(watchdog=800_000)
    await bench.set_modes(ALL_HYBRID)
    watch = bench.watch

    # long reads keep the queues busy, so the entry still drains when the request falls
    reads = [bench.read(base + 0x4000, 2048, arid=cs) for cs, base in REGIONS.items()]
    await ClockCycles(dut.clk, 20)
    bench.request(1)
    await ClockCycles(dut.clk, 6)
    bench.request(0)
    assert str(dut.pwr_ack.value) == "0", "pwr_ack rose within 6 cycles of the request"
    rose = await bench.wait_ack(1)
    fell = await bench.wait_ack(0)
    asked = watch.first("req_rise")
    for cs in REGIONS:
        assert len(bench.sleep_entries(cs, asked, rose)) == 1, f"CS{cs} got no single entry op before pwr_ack rose"
        assert len(bench.bursts(cs, "wake", rose, fell)) == 1, f"CS{cs} got no single wake pulse before pwr_ack fell"
    await bench.wait(*reads)
    await bench.check_wake_clean(ALL_CS)

    # a new request during the exit waits for the exit to finish
    await bench.enter()
    bench.request(0)
    released = watch.cycle()
    await bench.env.wait_for(lambda: bench.bursts(0, "wake", released), limit=20_000)
    bench.request(1)
    fell = await bench.wait_ack(0)
    for cs in REGIONS:
        wakes = bench.bursts(cs, "wake", released, fell)
        assert len(wakes) == 1, f"CS{cs}: {len(wakes)} wake pulses in the exit that the new request met"
        checks = bench.bursts(cs, "pattern", wakes[0]["end"], fell)
        assert checks, f"CS{cs} was not verified before pwr_ack fell"
    rose = await bench.wait_ack(1)
    for cs in REGIONS:
        assert len(bench.sleep_entries(cs, fell, rose)) == 1, f"CS{cs} got no entry op in the second sleep cycle"
    await bench.leave()
    await bench.check_wake_clean(ALL_CS)
    await bench.wait(*(bench.read(base + 0x4000, 64, arid=cs) for cs, base in REGIONS.items()))
    await bench.finish()


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def request_with_write_owing_data(dut):
    """A write owes all its W data when pwr_req rises, and the master sends it only after the R of a later read."""
    bench = PwrBench(dut, seed=66)
    await bench.start(watchdog=800_000)
    await bench.set_modes(ALL_HYBRID)
    watch = bench.watch

    finish = await bench.partial_write(REGIONS[1] + 0x600, beats=4, sent=0, awid=1)
    bench.request(1)
    await ClockCycles(dut.clk, 20)
    [result] = await bench.wait(bench.read(REGIONS[0] + 0x80, 64, arid=4))
    assert int(result.resp) == tlm.RESP_OKAY, f"read during the entry answered {result.resp}"
    assert watch.ar_cycles[-1] > watch.first("req_rise"), "the read was accepted before pwr_req rose"
    assert str(dut.pwr_ack.value) == "0", "pwr_ack rose while a write owed all its data"
    resp = await finish()
    assert resp == tlm.RESP_OKAY, f"write answered {tlm.RESP_NAMES[resp]}"
    entered = await bench.wait_ack(1)
    assert watch.b_cycles[-1] < entered, "pwr_ack rose before the write's B"

    await ClockCycles(dut.clk, 1000)
    await bench.leave()
    await bench.check_wake_clean(ALL_CS)
    await bench.wait(bench.read(REGIONS[1] + 0x600, 32, arid=1))
    await bench.finish()


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def request_with_xip_mid_burst(dut):
    """pwr_req rises while a long XIP read returns beats under R backpressure and writes are queued."""
    bench = PwrBench(dut, seed=67)
    await bench.start(watchdog=800_000)
    await bench.set_modes(ALL_HYBRID)
    env = bench.env
    watch = bench.watch

    bench.hold(env.xip.r_channel, pause_generator(bench.rng, 0.6, (1, 6)))
    fetch = bench.fetch(REGIONS[2] + 0x3000, 1024, arid=5)
    writes = [bench.write(REGIONS[3] + 0x100, bench.data(512), awid=3), bench.write(REGIONS[2] + 0x3400, bench.data(200), awid=4)]
    await wait_handshake(dut, "xip_rvalid", "xip_rready")
    bench.request(1)
    entered = await bench.wait_ack(1)
    await bench.wait(fetch, *writes)
    assert watch.xip_last and watch.xip_last[-1] < entered, "pwr_ack rose before the XIP read returned its last beat"
    bench.release(env.xip.r_channel)

    await ClockCycles(dut.clk, 1000)
    await bench.leave()
    await bench.check_wake_clean(ALL_CS)
    await bench.wait(bench.fetch(REGIONS[2] + 0x3000, 1024, arid=5), bench.read(REGIONS[3] + 0x100, 512, arid=3))
    await bench.finish()


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def request_with_training_running(dut):
    """A running training ends before the entry ops, and one asked for during sleep runs after the wake."""
    bench = PwrBench(dut, seed=68)
    await bench.start(watchdog=1_500_000)
    await bench.set_modes(ALL_HYBRID)
    env = bench.env

    await env.write_reg("TRAIN", 0b0101)
    await ClockCycles(dut.clk, 100)
    asked = bench.watch.cycle()
    bench.request(1)
    entered = await bench.wait_ack(1, limit=150_000)
    assert not (await env.read_reg("TRAIN")) & 0b0101, "TRAIN still shows a training with pwr_ack high"
    for cs in (0, 2):
        status = await env.read_reg("CS_TR_STATUS", cs)
        assert status >> rm.TR_DONE & 1 and not status >> rm.TR_FAIL & 1, f"training of CS{cs} ended with TR_STATUS {status:#x}"
        reads = [b for b in bench.bursts(cs, "pattern", asked) if b["data_periods"] >= TRAINING_PERIODS]
        first_entry = min(b["start"] for other in (cs, cs + 1) for b in bench.sleep_entries(other, asked, entered))
        assert reads and reads[-1]["end"] <= first_entry, f"CS{cs}: training reads continued into the entry ops"

    await env.write_reg("TRAIN", 0b0010)
    await ClockCycles(dut.clk, 3000)
    assert (await env.read_reg("TRAIN")) & 0b0010, "the training asked for during sleep did not wait"
    fell = await bench.leave()
    waited = 0
    while (await env.read_reg("TRAIN")) & 0b0010:
        assert waited < 150_000, "the training asked for during sleep never ended"
        await ClockCycles(dut.clk, 256)
        waited += 260
    status = await env.read_reg("CS_TR_STATUS", 1)
    assert status >> rm.TR_DONE & 1 and not status >> rm.TR_FAIL & 1, f"training of CS1 ended with TR_STATUS {status:#x}"
    late = [b for b in bench.bursts(1, "pattern", entered) if b["data_periods"] >= TRAINING_PERIODS]
    assert late and late[0]["start"] >= fell, "the training asked for during sleep read before pwr_ack fell"
    await bench.check_wake_clean(ALL_CS)
    await bench.wait(*(bench.read(base + 0x200, 64, arid=cs) for cs, base in REGIONS.items()))
    await bench.finish()
