import random

import cocotb
from cocotb.triggers import ClockCycles

from traffic.bench import REGIONS, RandomTraffic, TrafficBench
from env import regmap as rm
from env.els_env import test_seed
from model import tlm
from stress_trace import attach

COUNT = 150


def seed_of(knob):
    return random.Random(f"firmware:{knob}:{test_seed()}").randrange(1, 1 << 30)


async def traffic_with(dut, knob, firmware, regions=REGIONS, **fields):
    """Random traffic on both ports while ``firmware(bench, rng, done)`` runs beside it."""
    seed = seed_of(knob)
    bench = TrafficBench(dut, seed=seed)
    await bench.start(watchdog=600_000, regions=regions, **fields)
    attach(bench)
    bench.env.set_backpressure(ready=0.3, valid=0.2, burst=(1, 6))
    done = []
    task = cocotb.start_soon(firmware(bench, random.Random(seed), done))
    await RandomTraffic(bench, seed, window=0x1000).run(COUNT)
    done.append(True)
    await task
    bench.clear_backpressure()
    await bench.finish(limit=100_000)
    assert bench.sb.read_count + bench.sb.write_count >= COUNT, "fewer responses than transactions"
    return bench


# COMMITS UNDER TRAFFIC
@cocotb.test(timeout_time=20, timeout_unit="ms")
async def stress_commit_under_traffic(dut):
    """Commits of unchanged settings, some with SEND, drain and hold a channel while traffic runs."""
    commits = []

    async def firmware(bench, rng, done):
        while not done:
            await ClockCycles(dut.clk, rng.randrange(100, 1500))
            cs = rng.randrange(4)
            fields = {key: value for key, value in vars(bench.env.cs_cfg[cs]).items() if key != "cs"}
            await bench.env.configure_cs(cs, send=rng.random() < 0.5, **fields)
            commits.append(cs)

    await traffic_with(dut, "commit", firmware)
    dut._log.info("commits under traffic: %s", commits)
    assert commits, "no commit ran under traffic"


# MAINTENANCE BETWEEN BURSTS
@cocotb.test(timeout_time=20, timeout_unit="ms")
async def stress_mnt_beside_traffic(dut):
    """Register writes and wake pulses on a disabled CS run between the bursts of its channel partner."""
    ops = []

    async def firmware(bench, rng, done):
        while not done:
            await ClockCycles(dut.clk, rng.randrange(50, 800))
            if rng.random() < 0.7:
                await bench.env.mnt(1, rm.OP_REG, rm.TMPL_CFG_BASE + 1)
                ops.append("reg")
            else:
                await bench.env.mnt(1, rm.OP_WAKE)
                ops.append("wake")

    regions = {cs: REGIONS[cs] for cs in (0, 2, 3)}
    bench = await traffic_with(dut, "mnt", firmware, regions=regions)
    dut._log.info("maintenance ops beside traffic: %d register writes, %d wakes", ops.count("reg"), ops.count("wake"))
    assert ops, "no maintenance op ran"
    device = bench.env.device(1)
    assert len(device.reg_log) >= ops.count("reg"), f"CS1 saw {len(device.reg_log)} register writes, {ops.count('reg')} were sent"


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def stress_commit_new_latency(dut):
    """Commits with SEND move latency, latency mode and CK ratio while traffic runs.

    The CS# limit is kept far above every piece, so only the latency and the period
    length change between the old and the new settings.
    """
    commits = []

    async def firmware(bench, rng, done):
        while not done:
            await ClockCycles(dut.clk, rng.randrange(100, 1500))
            cs = rng.randrange(4)
            fields = {key: value for key, value in vars(bench.env.cs_cfg[cs]).items() if key != "cs"}
            fields.update(lat=rng.randint(3, 16), var_lat=rng.randrange(2), ck_div=rng.randrange(2))
            await bench.configure(cs, **fields)
            commits.append((cs, fields["lat"], fields["var_lat"], fields["ck_div"]))

    await traffic_with(dut, "latency", firmware, cs_max=4095)
    dut._log.info("commits under traffic (cs, lat, var_lat, ck_div): %s", commits)
    assert commits, "no commit ran under traffic"


# SILENT DEVICE AMONG WORKING ONES
@cocotb.test(timeout_time=20, timeout_unit="ms")
async def stress_silent_device(dut):
    """CS 3 never drives RWDS: its reads end in timeouts while the other three serve traffic."""
    async def firmware(bench, rng, done):
        bench.env.device(3).no_rwds = True
        bench.model.rwds_fault[3] = True

    bench = await traffic_with(dut, "silent", firmware, overrides={3: dict(timeout=8)})
    failed = [txn for txn in bench.sb.completed_reads if txn.cs == 3 and tlm.RESP_SLVERR in txn.beat_resp]
    assert failed, "no read of the silent device ended in SLVERR"
    err = await bench.env.read_reg("ERR")
    assert err >> rm.ERR_TIMEOUT_LSB & 3 == 2, f"ERR {err:#x}, expected the timeout bit of channel 1 only"
